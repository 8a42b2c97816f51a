// Ring registers and statistics of the 32 VF rings, with enable, doorbell and shutdown checks.
`include "cm_widths.vh"

module cm_dma_regs (
    input wire clk,
    input wire rst_n,

    // REGISTER BUS
    input  wire                  rb_valid,
    input  wire                  rb_write,
    input  wire [          31:0] rb_wdata,
    input  wire [           3:0] rb_be,
    input  wire [`CM_FUNC_W-1:0] rb_func,
    input  wire [          15:0] rb_addr,
    output wire                  read_hit,  // registered by the caller
    output reg  [          31:0] read_data,

    // RING EVENTS
    input wire [  `CM_DMA_RINGS-1:0] flr,
    input wire [  `CM_DMA_RINGS-1:0] take_data,
    input wire [  `CM_DMA_RINGS-1:0] take_wb,
    input wire [ `CM_DMA_RING_W-1:0] send_ring,
    input wire [  `CM_DMA_RINGS-1:0] msg,
    input wire [  `CM_DMA_RINGS-1:0] discard,
    input wire                       stop_valid,
    input wire [ `CM_DMA_RING_W-1:0] stop_ring,
    input wire [`CM_DMA_CAUSE_W-1:0] stop_cause,
    input wire [     `CM_PAGE_W-1:0] stop_page,
    input wire [  `CM_DMA_RINGS-1:0] xlat_wait,

    // RING STATE
    output wire [`CM_DMA_RINGS-1:0] enabled,
    output wire [`CM_DMA_RINGS-1:0] running,
    output wire [`CM_DMA_RINGS-1:0] start,  // enable accepted, checks done this cycle
    output wire [`CM_DMA_RINGS-1:0] shut,  // ring shut down in the previous cycle
    output wire [`CM_DMA_RINGS-1:0] full,
    output wire [`CM_DMA_RINGS*`CM_DMA_LINE_W-1:0] base_flat,
    output wire [`CM_DMA_RINGS*`CM_RING_K_W-1:0] size_flat,
    output wire [`CM_DMA_RINGS*`CM_RING_IDX_W-1:0] prod_flat,
    output wire [`CM_DMA_RINGS*`CM_DMA_WB_ADDR_W-1:0] wb_flat,
    output wire [`CM_DMA_RINGS*`CM_RING_THRESH_W-1:0] thresh_flat,
    output wire [`CM_DMA_RINGS*`CM_DMA_STATUS_W-1:0] status_flat
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_regs.vh"
  `include "cm_dma.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NR = CM_DMA_RINGS;
  localparam RW = CM_DMA_RING_W;
  localparam IW = CM_RING_IDX_W;
  localparam TW = CM_RING_THRESH_W;
  localparam KW = CM_RING_K_W;
  localparam BASE_W = CM_DMA_LINE_W;
  localparam WB_W = CM_DMA_WB_ADDR_W;
  localparam [KW-1:0] SIZE_DEF = CM_RING_K_MIN;
  localparam SW = CM_DMA_STATUS_W;
  localparam STAT_W = 32;
  localparam BASE_LO_W = 32 - CM_DMA_LINE_LO;
  localparam WB_LO_W = 32 - CM_DMA_WB_LO;
  localparam FAULT_LO_W = 32 - CM_DMA_PAGE_SHIFT;
  localparam [7:0] RING_REG_PAGE = CM_RING_BASE_LO[15:8];
  localparam [5:0] RING_REG_LAST = CM_RING_SHUTDOWNS[7:2];

  reg     [        BASE_W-1:0] base_q     [0:NR-1];
  reg     [            KW-1:0] size_q     [0:NR-1];
  reg     [            IW-1:0] cons_q     [0:NR-1];
  reg     [            IW-1:0] prod_q     [0:NR-1];
  reg     [          WB_W-1:0] wb_q       [0:NR-1];
  reg     [            TW-1:0] thresh_q   [0:NR-1];
  reg     [CM_DMA_CAUSE_W-1:0] cause_q    [0:NR-1];
  reg     [     CM_PAGE_W-1:0] fault_q    [0:NR-1];
  reg     [        STAT_W-1:0] entries_q  [0:NR-1];
  reg     [        STAT_W-1:0] wbs_q      [0:NR-1];
  reg     [        STAT_W-1:0] msgs_q     [0:NR-1];
  reg     [        STAT_W-1:0] discards_q [0:NR-1];
  reg     [        STAT_W-1:0] shutdowns_q[0:NR-1];
  reg     [            NR-1:0] enabled_q;
  reg     [            NR-1:0] running_q;
  reg     [            NR-1:0] start_q;
  reg     [            NR-1:0] shut_q;

  integer                      r;

  function [IW-1:0] index_mask;
    input [KW-1:0] k;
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
  wire [RW-1:0] ring = cm_dma_ring_of(rb_func);
  wire func_ok = (rb_func != {CM_FUNC_W{1'b0}}) && (rb_func <= NR);
  wire hit = func_ok && (rb_addr[15:8] == RING_REG_PAGE) && (rb_addr[7:2] <= RING_REG_LAST);
  wire write = rb_valid && rb_write && hit;
  wire write_base_lo = write && (rb_addr == CM_RING_BASE_LO);
  wire write_base_hi = write && (rb_addr == CM_RING_BASE_HI);
  wire write_size = write && (rb_addr == CM_RING_SIZE) && rb_be[0];
  wire write_ctrl = write && (rb_addr == CM_RING_CTRL) && rb_be[0];
  wire write_cons = write && (rb_addr == CM_RING_CONS);
  wire write_wb_lo = write && (rb_addr == CM_RING_WB_LO);
  wire write_wb_hi = write && (rb_addr == CM_RING_WB_HI);
  wire write_thresh = write && (rb_addr == CM_RING_THRESH);

  // Merged words are wider than the fields they update.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] base_lo_new = merge(
      {base_q[ring][BASE_LO_W-1:0], {CM_DMA_LINE_LO{1'b0}}}, rb_wdata, rb_be
  );
  wire [31:0] base_hi_new = merge(base_q[ring][BASE_W-1:BASE_LO_W], rb_wdata, rb_be);
  wire [31:0] wb_lo_new = merge({wb_q[ring][WB_LO_W-1:0], {CM_DMA_WB_LO{1'b0}}}, rb_wdata, rb_be);
  wire [31:0] wb_hi_new = merge(wb_q[ring][WB_W-1:WB_LO_W], rb_wdata, rb_be);
  wire [31:0] cons_new = merge({{(32 - IW) {1'b0}}, cons_q[ring]}, rb_wdata, rb_be);
  wire [31:0] thresh_new = merge({{(32 - TW) {1'b0}}, thresh_q[ring]}, rb_wdata, rb_be);
  /* verilator lint_on UNUSEDSIGNAL */

  // DOORBELL CHECK
  // The consumer is stored in the write cycle, so reads see it at once. The
  // range check follows one cycle later against the producer of the write
  // cycle, since an entry taken after the doorbell cannot have been read yet.
  reg doorbell_valid_q;
  reg [RW-1:0] doorbell_ring_q;
  reg [IW-1:0] doorbell_old_q;
  reg [IW-1:0] doorbell_new_q;
  reg [IW-1:0] doorbell_mask_q;
  reg [IW-1:0] doorbell_prod_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doorbell_valid_q <= 1'b0;
      doorbell_ring_q  <= {RW{1'b0}};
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
      stop_hit[r] = stop_valid && (stop_ring == r[RW-1:0]) && enabled_q[r] && running_q[r];
      shut_now[r] = (start_q[r] && (bad_size[r] || bad_base[r])) || stop_hit[r] ||
                    (doorbell_bad && (doorbell_ring_q == r[RW-1:0]));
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

          // Writes of this ring come last, so a write that lands in the
          // cycle of an event of the same ring wins: a disable in the cycle
          // of the enable's check leaves the ring stopped, and an enable in
          // the cycle of a take leaves the producer cleared.
          if (ring == r[RW-1:0]) begin
            if (write_base_lo && !enabled_q[r]) begin
              base_q[r][BASE_LO_W-1:0] <= base_lo_new[31:CM_DMA_LINE_LO];
            end
            if (write_base_hi && !enabled_q[r]) begin
              base_q[r][BASE_W-1:BASE_LO_W] <= base_hi_new;
            end
            if (write_size && !enabled_q[r]) begin
              size_q[r] <= rb_wdata[KW-1:0];
            end
            if (write_wb_lo) begin
              wb_q[r][WB_LO_W-1:0] <= wb_lo_new[31:CM_DMA_WB_LO];
            end
            if (write_wb_hi) begin
              wb_q[r][WB_W-1:WB_LO_W] <= wb_hi_new;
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
        end
      end
    end
  end

  // STATISTICS
  // Entries and write-backs count in the cycle after the take, as the
  // producer does, so a read never misses a write that was taken before it.
  // A take is the start on TX of the oldest TLP the engine has on the TX
  // arbiter, and it only selects a sum made a cycle earlier for that TLP's
  // ring. The engine's TLPs start at least two cycles apart, so no take
  // changes the sum in between. Discards and shutdowns send no TLP and count
  // one cycle later.
  reg [STAT_W-1:0] entries_next_q;
  reg [STAT_W-1:0] wbs_next_q;
  reg [NR-1:0] discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_next_q <= {{(STAT_W - 1) {1'b0}}, 1'b1};
      wbs_next_q     <= {{(STAT_W - 1) {1'b0}}, 1'b1};
      discard_q      <= {NR{1'b0}};
      for (r = 0; r < NR; r = r + 1) begin
        entries_q[r]   <= {STAT_W{1'b0}};
        wbs_q[r]       <= {STAT_W{1'b0}};
        msgs_q[r]      <= {STAT_W{1'b0}};
        discards_q[r]  <= {STAT_W{1'b0}};
        shutdowns_q[r] <= {STAT_W{1'b0}};
      end
    end else begin
      entries_next_q <= entries_q[send_ring] + 1'b1;
      wbs_next_q     <= wbs_q[send_ring] + 1'b1;
      discard_q      <= discard;
      for (r = 0; r < NR; r = r + 1) begin
        if (flr[r]) begin
          entries_q[r]   <= {STAT_W{1'b0}};
          wbs_q[r]       <= {STAT_W{1'b0}};
          msgs_q[r]      <= {STAT_W{1'b0}};
          discards_q[r]  <= {STAT_W{1'b0}};
          shutdowns_q[r] <= {STAT_W{1'b0}};
        end else begin
          if (take_data[r]) begin
            entries_q[r] <= entries_next_q;
          end
          if (take_wb[r]) begin
            wbs_q[r] <= wbs_next_q;
          end
          if (msg[r]) begin
            msgs_q[r] <= msgs_q[r] + 1'b1;
          end
          if (discard_q[r]) begin
            discards_q[r] <= discards_q[r] + 1'b1;
          end
          if (shut_q[r]) begin
            shutdowns_q[r] <= shutdowns_q[r] + 1'b1;
          end
        end
      end
    end
  end

  // READ DATA
  reg [SW-1:0] status[0:NR-1];

  always @(*) begin
    for (r = 0; r < NR; r = r + 1) begin
      status[r] = {SW{1'b0}};
      status[r][CM_RING_ST_RUNNING] = running_q[r];
      status[r][CM_RING_ST_CAUSE_LO+:CM_DMA_CAUSE_W] = cause_q[r];
      status[r][CM_RING_ST_XLAT_WAIT] = xlat_wait[r];
    end
  end

  assign read_hit = rb_valid && hit;

  always @(*) begin
    case (rb_addr)
      CM_RING_BASE_LO:   read_data = {base_q[ring][BASE_LO_W-1:0], {CM_DMA_LINE_LO{1'b0}}};
      CM_RING_BASE_HI:   read_data = base_q[ring][BASE_W-1:BASE_LO_W];
      CM_RING_SIZE:      read_data = {{(32 - KW) {1'b0}}, size_q[ring]};
      CM_RING_CTRL:      read_data = {31'd0, enabled_q[ring]};
      CM_RING_CONS:      read_data = {{(32 - IW) {1'b0}}, cons_q[ring]};
      CM_RING_PROD:      read_data = {{(32 - IW) {1'b0}}, prod_q[ring]};
      CM_RING_WB_LO:     read_data = {wb_q[ring][WB_LO_W-1:0], {CM_DMA_WB_LO{1'b0}}};
      CM_RING_WB_HI:     read_data = wb_q[ring][WB_W-1:WB_LO_W];
      CM_RING_THRESH:    read_data = {{(32 - TW) {1'b0}}, thresh_q[ring]};
      CM_RING_STATUS:    read_data = {{(32 - SW) {1'b0}}, status[ring]};
      CM_RING_FAULT_LO:  read_data = {fault_q[ring][FAULT_LO_W-1:0], {CM_DMA_PAGE_SHIFT{1'b0}}};
      CM_RING_FAULT_HI:  read_data = fault_q[ring][CM_PAGE_W-1:FAULT_LO_W];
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
      assign size_flat[g*KW+:KW] = size_q[g];
      assign prod_flat[g*IW+:IW] = prod_q[g];
      assign wb_flat[g*WB_W+:WB_W] = wb_q[g];
      assign thresh_flat[g*TW+:TW] = thresh_q[g];
      assign status_flat[g*SW+:SW] = status[g];
    end
  endgenerate

  assign enabled = enabled_q;
  assign running = running_q;
  assign start   = start_q;
  assign shut    = shut_q;

endmodule
