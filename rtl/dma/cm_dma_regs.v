// Ring registers and statistics of the 32 VF rings, with enable, doorbell and shutdown checks.
module cm_dma_regs (
    input wire clk,
    input wire rst_n,

    // REGISTER BUS
    input  wire        rb_valid,
    input  wire        rb_write,
    input  wire [31:0] rb_wdata,
    input  wire [ 3:0] rb_be,
    input  wire [ 5:0] rb_func,
    input  wire [15:0] rb_addr,
    output wire        read_hit,  // registered by the caller
    output reg  [31:0] read_data,

    // RING EVENTS
    input wire [31:0] flr,
    input wire [31:0] take_data,
    input wire [31:0] take_wb,
    input wire [ 4:0] send_ring,
    input wire [31:0] msg,
    input wire [31:0] discard,
    input wire        stop_valid,
    input wire [ 4:0] stop_ring,
    input wire [ 2:0] stop_cause,
    input wire [51:0] stop_page,
    input wire [31:0] xlat_wait,

    // RING STATE
    output wire [  31:0] enabled,
    output wire [  31:0] running,
    output wire [  31:0] start,        // enable accepted, checks done this cycle
    output wire [  31:0] shut,         // ring shut down in the previous cycle
    output wire [  31:0] full,
    output wire [1855:0] base_flat,    // address bits 63:6, 58 per ring
    output wire [ 127:0] size_flat,
    output wire [ 447:0] prod_flat,
    output wire [1951:0] wb_flat,      // address bits 63:3, 61 per ring
    output wire [ 479:0] thresh_flat,
    output wire [ 159:0] status_flat
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NR = CM_NVF;
  localparam IW = CM_RING_IDX_W;
  localparam TW = CM_RING_THRESH_W;
  localparam BASE_W = 58;
  localparam WB_W = 61;
  localparam [3:0] SIZE_DEF = CM_RING_K_MIN;

  reg     [   BASE_W-1:0] base_q     [0:NR-1];
  reg     [          3:0] size_q     [0:NR-1];
  reg     [       IW-1:0] cons_q     [0:NR-1];
  reg     [       IW-1:0] prod_q     [0:NR-1];
  reg     [     WB_W-1:0] wb_q       [0:NR-1];
  reg     [       TW-1:0] thresh_q   [0:NR-1];
  reg     [          2:0] cause_q    [0:NR-1];
  reg     [CM_PAGE_W-1:0] fault_q    [0:NR-1];
  reg     [         31:0] entries_q  [0:NR-1];
  reg     [         31:0] wbs_q      [0:NR-1];
  reg     [         31:0] msgs_q     [0:NR-1];
  reg     [         31:0] discards_q [0:NR-1];
  reg     [         31:0] shutdowns_q[0:NR-1];
  reg     [       NR-1:0] enabled_q;
  reg     [       NR-1:0] running_q;
  reg     [       NR-1:0] start_q;
  reg     [       NR-1:0] shut_q;

  integer                 r;

  function [IW-1:0] index_mask;
    input [3:0] k;
    begin
      index_mask = ~({IW{1'b1}} << k);
    end
  endfunction

  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] be;
    integer b;
    begin
      for (b = 0; b < 4; b = b + 1) begin
        merge[8*b+:8] = be[b] ? data[8*b+:8] : old[8*b+:8];
      end
    end
  endfunction

  // DECODE
  wire [   4:0] ring = rb_func[4:0] - 5'd1;
  wire          func_ok = (rb_func != 6'd0) && (rb_func <= NR);
  wire          hit = func_ok && (rb_addr[15:8] == 8'h01) && (rb_addr[7:2] <= 6'd16);
  wire          write = rb_valid && rb_write && hit;
  wire          write_base_lo = write && (rb_addr == CM_RING_BASE_LO);
  wire          write_base_hi = write && (rb_addr == CM_RING_BASE_HI);
  wire          write_size = write && (rb_addr == CM_RING_SIZE) && rb_be[0];
  wire          write_ctrl = write && (rb_addr == CM_RING_CTRL) && rb_be[0];
  wire          write_cons = write && (rb_addr == CM_RING_CONS);
  wire          write_wb_lo = write && (rb_addr == CM_RING_WB_LO);
  wire          write_wb_hi = write && (rb_addr == CM_RING_WB_HI);
  wire          write_thresh = write && (rb_addr == CM_RING_THRESH);

  // Merged words are wider than the fields they update.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  31:0] base_lo_new = merge({base_q[ring][25:0], 6'd0}, rb_wdata, rb_be);
  wire [  31:0] base_hi_new = merge(base_q[ring][57:26], rb_wdata, rb_be);
  wire [  31:0] wb_lo_new = merge({wb_q[ring][28:0], 3'd0}, rb_wdata, rb_be);
  wire [  31:0] wb_hi_new = merge(wb_q[ring][60:29], rb_wdata, rb_be);
  wire [  31:0] cons_new = merge({{(32 - IW) {1'b0}}, cons_q[ring]}, rb_wdata, rb_be);
  wire [  31:0] thresh_new = merge({{(32 - TW) {1'b0}}, thresh_q[ring]}, rb_wdata, rb_be);
  /* verilator lint_on UNUSEDSIGNAL */

  // DOORBELL CHECK
  // The consumer is stored in the write cycle, so reads see it at once. The
  // range check follows one cycle later against the producer of the write
  // cycle, since an entry taken after the doorbell cannot have been read yet.
  reg           doorbell_valid_q;
  reg  [   4:0] doorbell_ring_q;
  reg  [IW-1:0] doorbell_old_q;
  reg  [IW-1:0] doorbell_new_q;
  reg  [IW-1:0] doorbell_mask_q;
  reg  [IW-1:0] doorbell_prod_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doorbell_valid_q <= 1'b0;
      doorbell_ring_q  <= 5'd0;
      doorbell_old_q   <= {IW{1'b0}};
      doorbell_new_q   <= {IW{1'b0}};
      doorbell_mask_q  <= {IW{1'b0}};
      doorbell_prod_q  <= {IW{1'b0}};
    end else begin
      doorbell_valid_q <= write_cons && enabled_q[ring] && running_q[ring];
      doorbell_ring_q  <= ring;
      doorbell_old_q   <= cons_q[ring];
      doorbell_new_q   <= cons_new[IW-1:0];
      doorbell_mask_q  <= index_mask(size_q[ring]);
      doorbell_prod_q  <= prod_q[ring];
    end
  end

  wire [IW-1:0] doorbell_moved = (doorbell_new_q - doorbell_old_q) & doorbell_mask_q;
  wire [IW-1:0] doorbell_room = (doorbell_prod_q - doorbell_old_q) & doorbell_mask_q;
  wire doorbell_bad = doorbell_valid_q && running_q[doorbell_ring_q] &&
                (((doorbell_new_q & ~doorbell_mask_q) != {IW{1'b0}}) || (doorbell_moved > doorbell_room));

  // REGISTERS
  reg [NR-1:0] shut_now;
  reg [NR-1:0] bad_size;
  reg [NR-1:0] bad_base;
  reg [NR-1:0] stop_hit;

  always @(*) begin
    for (r = 0; r < NR; r = r + 1) begin
      bad_size[r] = (size_q[r] < CM_RING_K_MIN) || (size_q[r] > CM_RING_K_MAX);
      bad_base[r] = (base_q[r][IW-1:0] & index_mask(size_q[r])) != {IW{1'b0}};
      stop_hit[r] = stop_valid && (stop_ring == r[4:0]) && enabled_q[r] && running_q[r];
      shut_now[r] = (start_q[r] && (bad_size[r] || bad_base[r])) || stop_hit[r] ||
                    (doorbell_bad && (doorbell_ring_q == r[4:0]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NR; r = r + 1) begin
        base_q[r]   <= {BASE_W{1'b0}};
        size_q[r]   <= SIZE_DEF;
        cons_q[r]   <= {IW{1'b0}};
        prod_q[r]   <= {IW{1'b0}};
        wb_q[r]     <= {WB_W{1'b0}};
        thresh_q[r] <= {TW{1'b0}};
        cause_q[r]  <= CM_CAUSE_NONE;
        fault_q[r]  <= {CM_PAGE_W{1'b0}};
      end
      enabled_q <= {NR{1'b0}};
      running_q <= {NR{1'b0}};
      start_q   <= {NR{1'b0}};
      shut_q    <= {NR{1'b0}};
    end else begin
      for (r = 0; r < NR; r = r + 1) begin
        if (flr[r]) begin
          base_q[r]    <= {BASE_W{1'b0}};
          size_q[r]    <= SIZE_DEF;
          cons_q[r]    <= {IW{1'b0}};
          prod_q[r]    <= {IW{1'b0}};
          wb_q[r]      <= {WB_W{1'b0}};
          thresh_q[r]  <= {TW{1'b0}};
          cause_q[r]   <= CM_CAUSE_NONE;
          fault_q[r]   <= {CM_PAGE_W{1'b0}};
          enabled_q[r] <= 1'b0;
          running_q[r] <= 1'b0;
          start_q[r]   <= 1'b0;
          shut_q[r]    <= 1'b0;
        end else begin
          start_q[r] <= 1'b0;
          shut_q[r]  <= shut_now[r];

          // writes of this ring
          if (ring == r[4:0]) begin
            if (write_base_lo && !enabled_q[r]) begin
              base_q[r][25:0] <= base_lo_new[31:6];
            end
            if (write_base_hi && !enabled_q[r]) begin
              base_q[r][57:26] <= base_hi_new;
            end
            if (write_size && !enabled_q[r]) begin
              size_q[r] <= rb_wdata[3:0];
            end
            if (write_wb_lo) begin
              wb_q[r][28:0] <= wb_lo_new[31:3];
            end
            if (write_wb_hi) begin
              wb_q[r][60:29] <= wb_hi_new;
            end
            if (write_thresh) begin
              thresh_q[r] <= thresh_new[TW-1:0];
            end
            if (write_cons) begin
              cons_q[r] <= cons_new[IW-1:0];
            end
            if (write_ctrl && rb_wdata[0] && !enabled_q[r]) begin
              enabled_q[r] <= 1'b1;
              start_q[r]   <= 1'b1;
              cons_q[r]    <= {IW{1'b0}};
              prod_q[r]    <= {IW{1'b0}};
            end
            if (write_ctrl && !rb_wdata[0]) begin
              enabled_q[r] <= 1'b0;
              running_q[r] <= 1'b0;
            end
          end

          // producer
          if (take_data[r]) begin
            prod_q[r] <= (prod_q[r] + 1'b1) & index_mask(size_q[r]);
          end

          // enable checks and shutdowns
          if (start_q[r]) begin
            running_q[r] <= !bad_size[r] && !bad_base[r];
            cause_q[r] <= bad_size[r] ? CM_CAUSE_SIZE : bad_base[r] ? CM_CAUSE_BASE : CM_CAUSE_NONE;
          end else if (shut_now[r]) begin
            running_q[r] <= 1'b0;
            cause_q[r]   <= stop_hit[r] ? stop_cause : CM_CAUSE_DOORBELL;
          end
          if (stop_hit[r]) begin
            fault_q[r] <= stop_page;
          end
        end
      end
    end
  end

  // STATISTICS
  // Entries and write-backs count in the cycle after the take, as the
  // producer does, so a read never misses a write that was taken before it.
  // The take arrives late from the TX arbiter and only selects a sum made a
  // cycle earlier for the ring being sent, which no take can change while
  // its TLP is out. Discards and shutdowns send no TLP and count one cycle
  // later.
  reg [  31:0] entries_next_q;
  reg [  31:0] wbs_next_q;
  reg [NR-1:0] discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_next_q <= 32'd1;
      wbs_next_q     <= 32'd1;
      discard_q      <= {NR{1'b0}};
      for (r = 0; r < NR; r = r + 1) begin
        entries_q[r]   <= 32'd0;
        wbs_q[r]       <= 32'd0;
        msgs_q[r]      <= 32'd0;
        discards_q[r]  <= 32'd0;
        shutdowns_q[r] <= 32'd0;
      end
    end else begin
      entries_next_q <= entries_q[send_ring] + 32'd1;
      wbs_next_q     <= wbs_q[send_ring] + 32'd1;
      discard_q      <= discard;
      for (r = 0; r < NR; r = r + 1) begin
        if (flr[r]) begin
          entries_q[r]   <= 32'd0;
          wbs_q[r]       <= 32'd0;
          msgs_q[r]      <= 32'd0;
          discards_q[r]  <= 32'd0;
          shutdowns_q[r] <= 32'd0;
        end else begin
          if (take_data[r]) begin
            entries_q[r] <= entries_next_q;
          end
          if (take_wb[r]) begin
            wbs_q[r] <= wbs_next_q;
          end
          if (msg[r]) begin
            msgs_q[r] <= msgs_q[r] + 32'd1;
          end
          if (discard_q[r]) begin
            discards_q[r] <= discards_q[r] + 32'd1;
          end
          if (shut_q[r]) begin
            shutdowns_q[r] <= shutdowns_q[r] + 32'd1;
          end
        end
      end
    end
  end

  // READ DATA
  assign read_hit = rb_valid && hit;

  always @(*) begin
    case (rb_addr)
      CM_RING_BASE_LO:   read_data = {base_q[ring][25:0], 6'd0};
      CM_RING_BASE_HI:   read_data = base_q[ring][57:26];
      CM_RING_SIZE:      read_data = {28'd0, size_q[ring]};
      CM_RING_CTRL:      read_data = {31'd0, enabled_q[ring]};
      CM_RING_CONS:      read_data = {{(32 - IW) {1'b0}}, cons_q[ring]};
      CM_RING_PROD:      read_data = {{(32 - IW) {1'b0}}, prod_q[ring]};
      CM_RING_WB_LO:     read_data = {wb_q[ring][28:0], 3'd0};
      CM_RING_WB_HI:     read_data = wb_q[ring][60:29];
      CM_RING_THRESH:    read_data = {{(32 - TW) {1'b0}}, thresh_q[ring]};
      CM_RING_STATUS:    read_data = {27'd0, xlat_wait[ring], cause_q[ring], running_q[ring]};
      CM_RING_FAULT_LO:  read_data = {fault_q[ring][19:0], 12'd0};
      CM_RING_FAULT_HI:  read_data = fault_q[ring][51:20];
      CM_RING_ENTRIES:   read_data = entries_q[ring];
      CM_RING_WBS:       read_data = wbs_q[ring];
      CM_RING_MSGS:      read_data = msgs_q[ring];
      CM_RING_DISCARDS:  read_data = discards_q[ring];
      CM_RING_SHUTDOWNS: read_data = shutdowns_q[ring];
      default:           read_data = 32'd0;
    endcase
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_flat
      assign full[g] = (((prod_q[g] + 1'b1) & index_mask(size_q[g])) == cons_q[g]);
      assign base_flat[g*BASE_W+:BASE_W] = base_q[g];
      assign size_flat[g*4+:4] = size_q[g];
      assign prod_flat[g*IW+:IW] = prod_q[g];
      assign wb_flat[g*WB_W+:WB_W] = wb_q[g];
      assign thresh_flat[g*TW+:TW] = thresh_q[g];
      assign status_flat[g*5+:5] = {xlat_wait[g], cause_q[g], running_q[g]};
    end
  endgenerate

  assign enabled = enabled_q;
  assign running = running_q;
  assign start   = start_q;
  assign shut    = shut_q;

endmodule
