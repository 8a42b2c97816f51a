// Output queue of ring writes and write-backs, and the sender on the posted port.
module cm_dma_out (
    input wire clk,
    input wire rst_n,

    // STAGED ENTRIES
    input  wire        stage_valid,
    input  wire [ 4:0] stage_ring,
    input  wire        stage_buf,
    input  wire [57:0] stage_addr,      // address bits 63:6
    input  wire [ 1:0] stage_at,
    input  wire        stage_numbered,
    input  wire        stage_killed,
    input  wire        reserve,         // a final lookup will write one entry
    output wire        stage_room,

    // WRITE-BACKS
    input  wire        wb_valid,
    input  wire [ 4:0] wb_ring,
    input  wire [60:0] wb_addr,    // address bits 63:3
    input  wire [13:0] wb_prod,
    input  wire [ 4:0] wb_status,
    input  wire        wb_msg0,
    input  wire        wb_msg1,
    output wire        wb_accept,

    // RING STATE
    input wire [  31:0] kill_data,
    input wire [  31:0] ats_off,    // numbered writes drop, untranslated ones may go
    input wire [  31:0] kill_wb,
    input wire [  31:0] cancel_wb,  // write-back dropped with no redo
    input wire [1023:0] buf_data,

    // TX ARBITER, POSTED
    output wire         dma_txa_valid,
    input  wire         txa_dma_ready,
    output wire         dma_txa_sop,
    output wire         dma_txa_eop,
    output reg  [127:0] dma_txa_data,

    // MSI-X
    output reg       dma_msix_valid,
    output reg [5:0] dma_msix_func,
    output reg       dma_msix_vec,

    // EVENTS
    output wire [ 4:0] send_ring,
    output wire        release_valid,
    output wire        release_buf,
    output reg  [31:0] take_data,
    output reg  [31:0] take_wb,
    output reg  [31:0] entry_end,
    output reg  [31:0] discard,
    output reg  [31:0] wb_done,
    output reg  [31:0] wb_redo,
    output reg  [31:0] wb_redo_shut,
    output reg  [31:0] wb_redo_msg,
    output reg  [31:0] msg,
    output reg  [ 7:0] oldest
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 4;
  localparam [2:0] DATA_LAST = 3'd4;
  localparam [2:0] WB_LAST = 3'd1;
  localparam [9:0] DATA_DW = CM_ENTRY_BYTES / 4;
  localparam [9:0] WB_DW = 10'd2;

  // QUEUE SLOTS
  reg [DEPTH-1:0] is_wb_q;
  reg [4:0] ring_q[0:DEPTH-1];
  reg [DEPTH-1:0] buf_q;
  reg [61:0] addr_q[0:DEPTH-1];  // address bits 63:2
  reg [1:0] at_q[0:DEPTH-1];
  reg [DEPTH-1:0] numbered_q;
  reg [13:0] prod_q[0:DEPTH-1];
  reg [4:0] status_q[0:DEPTH-1];
  reg [DEPTH-1:0] msg0_q;
  reg [DEPTH-1:0] msg1_q;
  reg [DEPTH-1:0] killed_q;
  reg [DEPTH-1:0] cancel_q;
  reg [31:0] cancel_wb_q;
  reg [DEPTH-1:0] used_q;
  reg [1:0] wr_ptr_q;
  reg [1:0] rd_ptr_q;
  reg [2:0] count_q;

  integer i;

  // SENDER
  // The head of the queue is sent in place and leaves when it is taken.
  reg active_q;
  reg [2:0] beat_q;
  reg [4:0] send_ring_q;  // head ring a cycle late, for the statistics sums
  reg send_wb_q;  // head fields that steer the payload beats
  reg send_buf_q;

  // ROOM
  // A stage write arrives one cycle after its decision, so it is counted while
  // in flight, and a write-back leaves room for the stage's next write.
  wire [3:0] held = {1'b0, count_q} + {3'd0, reserve} + {3'd0, stage_valid};
  assign stage_room = (held < DEPTH);
  assign wb_accept  = wb_valid && !stage_valid && (held <= DEPTH - 2);

  // HEAD
  // A write whose first beat is offered but not yet taken is withdrawn, and
  // dropped like a queued one, in the cycle after a drop condition appears.
  // The withdrawal is registered, because the valid feeds the ready of every
  // posted producer through the merge. Once its first beat is taken a write
  // is sent whole.
  wire [1:0] head = rd_ptr_q;
  wire head_wb = is_wb_q[head];
  wire [4:0] head_ring = ring_q[head];
  wire head_kill = killed_q[head] ||
                   (head_wb ? kill_wb[head_ring] :
                    (kill_data[head_ring] || (numbered_q[head] ? ats_off[head_ring] : !ats_off[head_ring])));
  wire head_valid = (count_q != 3'd0);
  reg withdraw_q;
  wire first_offered = active_q && (beat_q == 3'd0);
  wire start = !active_q && head_valid && !head_kill;
  wire drop = (!active_q && head_valid && head_kill) || withdraw_q;
  wire last_beat = send_wb_q ? (beat_q == WB_LAST) : (beat_q == DATA_LAST);
  wire beat_go = dma_txa_valid && txa_dma_ready;
  wire take = beat_go && last_beat;
  wire pop = drop || take;
  wire push = stage_valid || wb_accept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= 2'd0;
      rd_ptr_q <= 2'd0;
      count_q  <= 3'd0;
      killed_q <= {DEPTH{1'b0}};
      cancel_q <= {DEPTH{1'b0}};
      cancel_wb_q <= 32'd0;
      used_q   <= {DEPTH{1'b0}};
      is_wb_q  <= {DEPTH{1'b0}};
      buf_q    <= {DEPTH{1'b0}};
      numbered_q    <= {DEPTH{1'b0}};
      msg0_q   <= {DEPTH{1'b0}};
      msg1_q   <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        ring_q[i]   <= 5'd0;
        addr_q[i]   <= 62'd0;
        at_q[i]     <= CM_AT_UNTRANSLATED;
        prod_q[i]   <= 14'd0;
        status_q[i] <= 5'd0;
      end
    end else begin
      // drops of queued writes
      cancel_wb_q <= cancel_wb;
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (used_q[i] && (is_wb_q[i] ? kill_wb[ring_q[i]] :
                          (kill_data[ring_q[i]] ||
                           (numbered_q[i] ? ats_off[ring_q[i]] : !ats_off[ring_q[i]])))) begin
          killed_q[i] <= 1'b1;
        end
        if (used_q[i] && is_wb_q[i] && cancel_wb_q[ring_q[i]]) begin
          cancel_q[i] <= 1'b1;
        end
      end

      if (push) begin
        used_q[wr_ptr_q]     <= 1'b1;
        is_wb_q[wr_ptr_q]    <= !stage_valid;
        ring_q[wr_ptr_q]     <= stage_valid ? stage_ring : wb_ring;
        buf_q[wr_ptr_q]      <= stage_buf;
        addr_q[wr_ptr_q]     <= stage_valid ? {stage_addr, 4'd0} : {wb_addr, 1'b0};
        at_q[wr_ptr_q]       <= stage_valid ? stage_at : CM_AT_UNTRANSLATED;
        numbered_q[wr_ptr_q] <= stage_valid && stage_numbered;
        prod_q[wr_ptr_q]     <= wb_prod;
        status_q[wr_ptr_q]   <= wb_status;
        msg0_q[wr_ptr_q]     <= !stage_valid && wb_msg0;
        msg1_q[wr_ptr_q]     <= !stage_valid && wb_msg1;
        killed_q[wr_ptr_q]   <= stage_valid && stage_killed;
        cancel_q[wr_ptr_q]   <= 1'b0;
        wr_ptr_q             <= wr_ptr_q + 2'd1;
      end
      if (pop) begin
        used_q[head] <= 1'b0;
        rd_ptr_q     <= rd_ptr_q + 2'd1;
      end
      if (push && !pop) begin
        count_q <= count_q + 3'd1;
      end else if (pop && !push) begin
        count_q <= count_q - 3'd1;
      end
    end
  end

  // SEND
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_ring_q <= 5'd0;
      send_wb_q   <= 1'b0;
      send_buf_q  <= 1'b0;
    end else begin
      send_ring_q <= head_ring;
      if (start) begin
        send_wb_q  <= head_wb;
        send_buf_q <= buf_q[head];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withdraw_q <= 1'b0;
    end else begin
      withdraw_q <= first_offered && !withdraw_q && !beat_go && head_kill;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beat_q   <= 3'd0;
    end else if (start) begin
      active_q <= 1'b1;
      beat_q   <= 3'd0;
    end else if (withdraw_q) begin
      active_q <= 1'b0;
    end else if (beat_go) begin
      beat_q <= beat_q + 3'd1;
      if (last_beat) begin
        active_q <= 1'b0;
      end
    end
  end

  // BEATS
  wire [5:0] head_func = {1'b0, head_ring} + 6'd1;
  wire [1:0] payload_beat = beat_q[1:0] - 2'd1;

  always @(*) begin
    dma_txa_data = 128'd0;
    if (beat_q == 3'd0) begin
      dma_txa_data[CM_PD_FUNC_LO+:6] = head_func;
      dma_txa_data[CM_PD_AT_LO+:2] = at_q[head];
      dma_txa_data[CM_PD_LEN_LO+:10] = send_wb_q ? WB_DW : DATA_DW;
      dma_txa_data[CM_PD_FBE_LO+:4] = 4'hF;
      dma_txa_data[CM_PD_LBE_LO+:4] = 4'hF;
      dma_txa_data[CM_PD_ADDR_LO+:64] = {addr_q[head], 2'b00};
    end else if (send_wb_q) begin
      dma_txa_data[63:0] = {27'd0, status_q[head], 18'd0, prod_q[head]};
    end else begin
      dma_txa_data = buf_data[512*send_buf_q+128*payload_beat+:128];
    end
  end

  assign send_ring     = send_ring_q;
  assign dma_txa_valid = active_q && !withdraw_q;
  assign dma_txa_sop   = (beat_q == 3'd0);
  assign dma_txa_eop   = last_beat;

  // EVENTS
  // The ring has already forgotten a cancelled write-back and may have queued
  // one for its next enable, so the old one must not end or repeat it. The
  // cancel is registered first for timing. A drop in its first cycle meets the
  // ring's own clear, so the late copy and the mark are enough.
  wire head_cancel = cancel_q[head] || cancel_wb_q[head_ring];

  assign release_valid = pop && !head_wb;
  assign release_buf   = buf_q[head];

  always @(*) begin
    take_data    = 32'd0;
    take_wb      = 32'd0;
    entry_end    = 32'd0;
    discard      = 32'd0;
    wb_done      = 32'd0;
    wb_redo      = 32'd0;
    wb_redo_shut = 32'd0;
    wb_redo_msg  = 32'd0;
    if (pop && !head_wb) begin
      take_data[head_ring] = take;
      discard[head_ring]   = drop;
      entry_end[head_ring] = 1'b1;
    end
    if (pop && head_wb) begin
      take_wb[head_ring] = take;
    end
    if (pop && head_wb && !head_cancel) begin
      wb_done[head_ring]      = 1'b1;
      wb_redo[head_ring]      = drop;
      wb_redo_shut[head_ring] = drop && msg1_q[head];
      wb_redo_msg[head_ring]  = drop && msg0_q[head];
    end
  end

  // RETIRED WRITE NUMBERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest <= 8'd0;
    end else if (pop && numbered_q[head]) begin
      oldest <= oldest + 8'd1;
    end
  end

  // MSI-X REQUESTS
  // A write-back that carries both vectors sends vector 1 in the next cycle.
  // Write-backs are two beats long, so that cycle never takes another one.
  reg second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_msix_valid <= 1'b0;
      dma_msix_func  <= 6'd0;
      dma_msix_vec   <= 1'b0;
      second_q       <= 1'b0;
    end else begin
      second_q <= take && head_wb && msg0_q[head] && msg1_q[head];
      if (second_q) begin
        dma_msix_valid <= 1'b1;
        dma_msix_vec   <= CM_VEC_RING_ERR[0];
      end else begin
        dma_msix_valid <= take && head_wb && (msg0_q[head] || msg1_q[head]);
        dma_msix_func  <= head_func;
        dma_msix_vec   <= msg0_q[head] ? CM_VEC_THRESH[0] : CM_VEC_RING_ERR[0];
      end
    end
  end

  always @(*) begin
    msg = 32'd0;
    if (dma_msix_valid) begin
      msg[dma_msix_func[4:0]-5'd1] = 1'b1;
    end
  end

endmodule
