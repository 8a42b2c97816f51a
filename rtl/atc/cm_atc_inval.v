// Invalidate queue, pending ITags, the clear, the drain and the completions.
module cm_atc_inval (
    input wire clk,
    input wire rst_n,

    // invalidate request from RX
    input wire        inv_valid,
    input wire [ 5:0] inv_func,
    input wire [ 4:0] inv_itag,
    input wire [15:0] inv_rid,
    input wire [51:0] inv_page,
    input wire [51:0] inv_mask,

    // drain
    input wire [7:0] seq_next,
    input wire [7:0] oldest,

    // clear
    output wire        clr_valid,
    output reg  [ 5:0] clr_func,
    output reg  [51:0] clr_page,
    output reg  [51:0] clr_mask,

    // invalidate completions to the TX arbiter
    output reg          cpl_valid,
    input  wire         cpl_ready,
    output wire [127:0] cpl_data,

    output wire ev_inval,
    output wire ev_sweep,
    output reg  number_hold  // pause write numbering
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NF = CM_NFUNC;
  localparam NT = CM_NITAG;
  localparam PW = CM_PAGE_W;
  localparam SW = CM_WSEQ_W;
  localparam QW = 6 + 5 + 16 + SW;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CLEAR = 3'd1;
  localparam [2:0] ST_RECORD = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_SEND = 3'd4;

  // ARRIVAL
  // An invalidate clears its range and marks requests stale in the cycle it
  // is handed over, so a completion that follows it on RX always finds its
  // request stale. The next number to give is recorded in the cycle after,
  // once a final lookup numbered in the clear cycle has counted.
  reg        arrive_q;
  reg [ 5:0] arrive_func_q;
  reg [ 4:0] arrive_itag_q;
  reg [15:0] arrive_rid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q      <= 1'b0;
      arrive_func_q <= 6'd0;
      arrive_itag_q <= 5'd0;
      arrive_rid_q  <= 16'd0;
    end else begin
      arrive_q <= inv_valid;
      if (inv_valid) begin
        arrive_func_q <= inv_func;
        arrive_itag_q <= inv_itag;
        arrive_rid_q  <= inv_rid;
      end
    end
  end

  // QUEUE
  wire          queue_full;
  wire          queue_empty;
  wire [QW-1:0] queue_head;
  wire          queue_push = arrive_q && !queue_full;
  wire          queue_pop;

  cm_fifo #(
      .WIDTH(QW),
      .DEPTH(CM_INVQ_DEPTH),
      .AW   (2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data({arrive_func_q, arrive_itag_q, arrive_rid_q, seq_next}),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .full     (queue_full),
      .empty    (queue_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire    [   5:0] head_func = queue_head[QW-1-:6];
  wire    [   4:0] head_itag = queue_head[QW-7-:5];
  wire    [  15:0] head_rid = queue_head[QW-12-:16];
  wire    [SW-1:0] head_record = queue_head[SW-1:0];

  // PENDING ITAGS AND REQUESTER IDS
  reg     [NT-1:0] pending_q                        [0:NF-1];
  reg     [  15:0] rid_q                            [0:NF-1];  // latest invalidate
  reg     [NF-1:0] any_pending;
  integer          f;

  always @(*) begin
    for (f = 0; f < NF; f = f + 1) begin
      any_pending[f] = |pending_q[f];
    end
  end

  wire [NF-1:0] sweep_first = any_pending & ~(any_pending - 1'b1);
  reg  [   5:0] sweep_func;
  reg  [NT-1:0] sweep_tags;
  reg  [  15:0] sweep_rid;

  always @(*) begin
    sweep_func = 6'd0;
    sweep_tags = {NT{1'b0}};
    sweep_rid  = 16'd0;
    for (f = 0; f < NF; f = f + 1) begin
      if (sweep_first[f]) begin
        sweep_func = f[5:0];
        sweep_tags = pending_q[f];
        sweep_rid  = rid_q[f];
      end
    end
  end

  // ENGINE
  reg [2:0] state_q;
  reg [NT-1:0] tags_q;  // ITags still to complete
  reg [15:0] dest_q;
  reg [SW-1:0] record_q;
  reg [NT-1:0] cpl_itag_q;
  reg [5:0] cpl_func_q;
  reg [5:0] sweep_func_q;

  wire idle = state_q == ST_IDLE;
  wire start_queue = idle && !queue_empty;
  wire start_sweep = idle && queue_empty && (|any_pending) && !inv_valid;
  wire [SW-1:0] drain_gap = oldest - record_q;
  wire drained = (state_q == ST_DRAIN) && !drain_gap[SW-1];
  wire cpl_take = cpl_valid && cpl_ready;
  wire [NT-1:0] tags_first = tags_q & ~(tags_q - 1'b1);

  assign queue_pop = start_queue;
  // An arrival clear wins over a sweep clear, which then waits a cycle.
  wire sweep_clear = (state_q == ST_CLEAR) && !inv_valid;

  assign clr_valid = inv_valid || (state_q == ST_CLEAR);

  always @(*) begin
    if (inv_valid) begin
      clr_func = inv_func;
      clr_page = inv_page;
      clr_mask = inv_mask;
    end else begin
      clr_func = sweep_func_q;
      clr_page = {PW{1'b0}};
      clr_mask = {PW{1'b1}};
    end
  end
  assign ev_inval = cpl_take;
  assign ev_sweep = start_sweep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      tags_q       <= {NT{1'b0}};
      dest_q       <= 16'd0;
      record_q     <= {SW{1'b0}};
      cpl_valid    <= 1'b0;
      cpl_itag_q   <= {NT{1'b0}};
      cpl_func_q   <= 6'd0;
      sweep_func_q <= 6'd0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_queue) begin
            state_q    <= ST_DRAIN;
            tags_q     <= {{(NT - 1) {1'b0}}, 1'b1} << head_itag;
            dest_q     <= head_rid;
            record_q   <= head_record;
            cpl_func_q <= head_func;
          end else if (start_sweep) begin
            state_q      <= ST_CLEAR;
            tags_q       <= sweep_tags;
            dest_q       <= sweep_rid;
            sweep_func_q <= sweep_func;
            cpl_func_q   <= sweep_func;
          end
        end

        // A sweep clears the whole function, then records as an arrival does
        ST_CLEAR: begin
          if (sweep_clear) begin
            state_q <= ST_RECORD;
          end
        end

        ST_RECORD: begin
          state_q  <= ST_DRAIN;
          record_q <= seq_next;
        end

        ST_DRAIN: begin
          if (drained) begin
            state_q    <= ST_SEND;
            cpl_valid  <= 1'b1;
            cpl_itag_q <= tags_first;
            tags_q     <= tags_q & ~tags_first;
          end
        end

        default: begin
          if (cpl_take) begin
            if (|tags_q) begin
              cpl_itag_q <= tags_first;
              tags_q     <= tags_q & ~tags_first;
            end else begin
              state_q   <= ST_IDLE;
              cpl_valid <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  // NUMBER ROOM
  // Records are compared modulo 256. An invalidation can wait in the queue
  // while earlier ones wait for TX, so numbering pauses before the oldest
  // record still waiting falls 128 numbers behind.
  wire guard_valid = (state_q == ST_DRAIN) || !queue_empty;
  wire [SW-1:0] guard_record = (state_q == ST_DRAIN) ? record_q : head_record;
  wire [SW-1:0] guard_gap = seq_next - guard_record;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_hold <= 1'b0;
    end else begin
      number_hold <= guard_valid && (guard_gap >= 8'd96);
    end
  end

  // PENDING UPDATE
  // A full queue turns the request into a pending bit, and a sweep clears
  // only the bits it snapshots, so a bit set in its start cycle stays.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (f = 0; f < NF; f = f + 1) begin
        pending_q[f] <= {NT{1'b0}};
        rid_q[f]     <= 16'd0;
      end
    end else begin
      for (f = 0; f < NF; f = f + 1) begin
        if (start_sweep && sweep_first[f]) begin
          pending_q[f] <= {NT{1'b0}};
        end
        if (arrive_q && queue_full && (arrive_func_q == f[5:0])) begin
          pending_q[f] <= (start_sweep && sweep_first[f] ? {NT{1'b0}} : pending_q[f])
              | ({{(NT - 1) {1'b0}}, 1'b1} << arrive_itag_q);
        end
        if (inv_valid && (inv_func == f[5:0])) begin
          rid_q[f] <= inv_rid;
        end
      end
    end
  end

  // COMPLETION DESCRIPTOR
  assign cpl_data = {
    cpl_itag_q,
    {(CM_PD_ITAG_LO - CM_PD_CC_LO - 3) {1'b0}},
    3'd1,
    dest_q,
    {(CM_PD_DEST_LO - CM_PD_KIND - 1) {1'b0}},
    1'b1,
    cpl_func_q
  };

endmodule
