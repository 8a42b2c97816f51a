// MSI-X tables, pending bits and messages of the 33 functions.
`include "cm_widths.vh"

module cm_msix (
    input wire clk,
    input wire rst_n,

    // REGISTER BUS
    input  wire                  rb_valid,
    input  wire                  rb_write,
    input  wire [          31:0] rb_wdata,
    input  wire [           3:0] rb_be,
    input  wire [`CM_FUNC_W-1:0] rb_func,
    input  wire [          15:0] rb_addr,
    output reg                   msix_rb_hit,
    output reg  [          31:0] msix_rb_rdata,

    // SIDEBAND AND FUNCTION CONTROL
    input  wire [`CM_NFUNC-1:0] msix_en,
    input  wire [`CM_NFUNC-1:0] msix_fmask,
    input  wire [`CM_NFUNC-1:0] bus_master_en,
    input  wire [`CM_NFUNC-1:0] ctl_flr_busy,
    output reg  [`CM_NFUNC-1:0] msix_flr_done,

    // EVENTS
    input wire                  dma_msix_valid,
    input wire [`CM_FUNC_W-1:0] dma_msix_func,
    input wire                  dma_msix_vec,
    input wire                  sfe_health_event,
    input wire                  ctl_msix_err,

    // TX ARBITER, POSTED
    output wire                  msix_txa_valid,
    input  wire                  txa_msix_ready,
    output wire                  msix_txa_sop,
    output wire                  msix_txa_eop,
    output wire [`CM_BEAT_W-1:0] msix_txa_data,
    input  wire                  txa_msix_done,
    input  wire                  txa_msix_sent
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_regs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NF = CM_NFUNC;
  localparam NV = CM_NFUNC * CM_MSIX_VECS;
  localparam IW = CM_FUNC_W + 1;  // vector index {function, vector}
  localparam [NV-1:0] ONE = {{(NV - 1) {1'b0}}, 1'b1};

  function [NV-1:0] decode;
    input [IW-1:0] index;
    begin
      decode = ONE << index;
    end
  endfunction

  function [IW-1:0] encode;
    input [NV-1:0] hot;
    integer i;
    begin
      encode = {IW{1'b0}};
      for (i = 0; i < NV; i = i + 1) begin
        if (hot[i]) begin
          encode = encode | i[IW-1:0];
        end
      end
    end
  endfunction

  // Bit i is the OR of bits i down to 0, in log2(NV) levels.
  function [NV-1:0] prefix_or;
    input [NV-1:0] bits;
    reg [NV-1:0] acc;
    integer span;
    begin
      acc = bits;
      for (span = 1; span < NV; span = span * 2) begin
        acc = acc | (acc << span);
      end
      prefix_or = acc;
    end
  endfunction

  function [31:0] merge;
    input [31:0] old;
    input [31:0] wdata;
    input [3:0] be;
    integer b;
    begin
      merge = old;
      for (b = 0; b < 4; b = b + 1) begin
        if (be[b]) begin
          merge[8*b+:8] = wdata[8*b+:8];
        end
      end
    end
  endfunction

  // STATE
  reg     [  31:0] table_addr_lo_q[0:NV-1];  // bits 1:0 stay 0
  reg     [  31:0] table_addr_hi_q[0:NV-1];
  reg     [  31:0] table_data_q   [0:NV-1];
  reg     [NV-1:0] table_mask_q;
  reg     [NV-1:0] pending_q;
  reg     [  31:0] msgs_q         [0:NF-1];

  integer          i;

  // PER-VECTOR CONTROLS
  reg     [NV-1:0] flr_vec;
  reg     [NV-1:0] allow_vec;

  always @(*) begin
    for (i = 0; i < NV; i = i + 1) begin
      flr_vec[i]   = ctl_flr_busy[i/2];
      allow_vec[i] = msix_en[i/2] & ~msix_fmask[i/2] & bus_master_en[i/2] & ~ctl_flr_busy[i/2];
    end
  end

  // EVENTS
  wire dma_event = dma_msix_valid && (dma_msix_func < NF);
  reg [NV-1:0] event_hot;

  always @(*) begin
    event_hot = {NV{1'b0}};
    if (dma_event) begin
      event_hot = decode({dma_msix_func, dma_msix_vec});
    end
    event_hot[CM_VEC_HEALTH] = event_hot[CM_VEC_HEALTH] | sfe_health_event;
    event_hot[CM_VEC_ERROR]  = event_hot[CM_VEC_ERROR] | ctl_msix_err;
  end

  // OUTPUT STAGE
  reg out_valid_q;
  reg out_payload_q;  // the payload beat is offered
  reg [IW-1:0] out_index_q;
  reg [NV-1:0] out_hot_q;  // out_index_q as one bit, zero while idle
  reg [CM_BEAT_W-1:0] out_beat_q;
  reg [31:0] out_data_q;

  // A descriptor not yet taken is withdrawn in the cycle after its vector may
  // no longer be sent. The check is registered because the valid feeds the
  // ready of every posted producer through the merge. The pending bit stays
  // set, so the message is built again once the vector is allowed.
  reg out_blocked_q;
  wire out_allowed = |(out_hot_q & ~table_mask_q & allow_vec);
  wire out_withdraw = out_valid_q && !out_payload_q && out_blocked_q;
  wire out_valid = out_valid_q && !out_withdraw;
  wire out_take = out_valid && txa_msix_ready;
  wire out_done = out_take && out_payload_q;
  wire [NV-1:0] done_hot = out_done ? out_hot_q : {NV{1'b0}};

  // ON THE ARBITER
  // A message whose last beat the arbiter has taken waits here until the
  // arbiter starts it on TX or withdraws it. The arbiter withdraws every
  // message of a function whose bus mastering was off or which was in FLR in
  // any cycle from the one its first beat was taken, and it sees both
  // through a register, as here. The same rule marks the record lost at once
  // and sets its pending bit again, as for a message withdrawn before the
  // arbiter took it.
  localparam ARB_DEPTH = 4;  // messages the arbiter's posted port can hold whole
  localparam ARB_AW = 2;

  reg [NF-1:0] master_q;
  reg [NF-1:0] flr_q;
  wire [NF-1:0] kill = ~master_q | flr_q;
  reg out_lost_q;
  reg [ARB_DEPTH-1:0] arb_used_q;
  reg [ARB_DEPTH-1:0] arb_lost_q;
  reg [IW-1:0] arb_index_q[0:ARB_DEPTH-1];
  reg [ARB_AW-1:0] arb_wr_q;
  reg [ARB_AW-1:0] arb_rd_q;
  reg [ARB_DEPTH-1:0] arb_lose;
  reg [NV-1:0] lost_hot;
  wire [CM_FUNC_W-1:0] port_func = out_index_q[IW-1:1];
  wire out_lost = (out_payload_q && out_lost_q) || kill[port_func];
  wire arb_sent = txa_msix_done && txa_msix_sent;

  always @(*) begin
    lost_hot = (out_done && out_lost) ? out_hot_q : {NV{1'b0}};
    for (i = 0; i < ARB_DEPTH; i = i + 1) begin
      arb_lose[i] = arb_used_q[i] && !arb_lost_q[i] && kill[arb_index_q[i][IW-1:1]] &&
          !(txa_msix_done && (arb_rd_q == i[ARB_AW-1:0]));
      if (arb_lose[i]) begin
        lost_hot = lost_hot | decode(arb_index_q[i]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_q   <= {NF{1'b0}};
      flr_q      <= {NF{1'b0}};
      out_lost_q <= 1'b0;
      arb_used_q <= {ARB_DEPTH{1'b0}};
      arb_lost_q <= {ARB_DEPTH{1'b0}};
      arb_wr_q   <= {ARB_AW{1'b0}};
      arb_rd_q   <= {ARB_AW{1'b0}};
      for (i = 0; i < ARB_DEPTH; i = i + 1) begin
        arb_index_q[i] <= {IW{1'b0}};
      end
    end else begin
      master_q <= bus_master_en;
      flr_q    <= ctl_flr_busy;
      if (out_take || out_payload_q) begin
        out_lost_q <= out_lost;
      end
      arb_lost_q <= arb_lost_q | arb_lose;
      // With all places used, a report and a take in one cycle name the
      // same place, so the take is written last.
      if (txa_msix_done) begin
        arb_used_q[arb_rd_q] <= 1'b0;
        arb_rd_q             <= arb_rd_q + 1'b1;
      end
      if (out_done) begin
        arb_used_q[arb_wr_q]  <= 1'b1;
        arb_lost_q[arb_wr_q]  <= out_lost;
        arb_index_q[arb_wr_q] <= out_index_q;
        arb_wr_q              <= arb_wr_q + 1'b1;
      end
    end
  end

  // PENDING BITS
  // An event in the cycle the last beat is taken wins over the clear, so the
  // vector is sent again.
  wire [NV-1:0] pending_d = ~flr_vec & ((pending_q & ~done_hot) | event_hot | lost_hot);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {NV{1'b0}};
    end else begin
      pending_q <= pending_d;
    end
  end

  // SENDABLE VECTORS
  // The pick runs one cycle behind the pending bits and the pick register one
  // more, so a picked vector is checked again against the current state
  // before its descriptor is built.
  reg [NV-1:0] sendable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sendable_q <= {NV{1'b0}};
    end else begin
      sendable_q <= pending_d & ~table_mask_q & allow_vec;
    end
  end

  // ROUND-ROBIN PICK
  // The pick is held one-hot to keep decoders off the request mask and the
  // entry read. The lowest request above the last vector sent and the lowest
  // overall are found side by side and chosen at the end.
  reg [NV-1:0] pick_hot_q;  // zero while no pick is held
  reg [NV-1:0] pick_above_q;  // vectors after the last one sent

  // The held pick and the message on the port keep their pending bits until
  // the last beat is taken, so both are kept out of the request.
  wire [NV-1:0] request = sendable_q & ~pick_hot_q & ~out_hot_q;
  wire [NV-1:0] request_above = request & pick_above_q;
  wire [NV-1:0] first_above = request_above & ~(prefix_or(request_above) << 1);
  wire [NV-1:0] first_any = request & ~(prefix_or(request) << 1);
  wire [NV-1:0] grant_hot = (|request_above) ? first_above : first_any;
  wire [IW-1:0] pick_index = encode(pick_hot_q);

  // A pick is held until it is built or no longer sendable.
  wire [NV-1:0] ready_now = pending_q & ~table_mask_q & allow_vec;
  wire pick_ok = |(pick_hot_q & ready_now);
  wire build = pick_ok && (!out_valid_q || out_done);
  wire pick_load = !pick_ok || build;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_hot_q   <= {NV{1'b0}};
      pick_above_q <= {NV{1'b0}};
    end else begin
      if (pick_load) begin
        pick_hot_q <= grant_hot;
      end
      if (build) begin
        pick_above_q <= prefix_or(pick_hot_q) << 1;
      end
    end
  end

  // PICKED ENTRY
  reg [CM_ADDR_W-1:0] pick_addr;
  reg [31:0] pick_data;

  always @(*) begin
    pick_addr = {CM_ADDR_W{1'b0}};
    pick_data = 32'd0;
    for (i = 0; i < NV; i = i + 1) begin
      pick_addr = pick_addr | ({64{pick_hot_q[i]}} & {table_addr_hi_q[i], table_addr_lo_q[i]});
      pick_data = pick_data | ({32{pick_hot_q[i]}} & table_data_q[i]);
    end
  end

  // DESCRIPTOR
  reg [CM_BEAT_W-1:0] descriptor;

  always @(*) begin
    descriptor = {CM_BEAT_W{1'b0}};
    descriptor[CM_PD_FUNC_LO+:CM_FUNC_W] = pick_index[IW-1:1];
    descriptor[CM_PD_KIND] = 1'b0;
    descriptor[CM_PD_AT_LO+:CM_AT_W] = CM_AT_UNTRANSLATED;
    descriptor[CM_PD_LEN_LO+:CM_LEN_W] = 1;
    descriptor[CM_PD_FBE_LO+:CM_BE_W] = {CM_BE_W{1'b1}};
    descriptor[CM_PD_LBE_LO+:CM_BE_W] = {CM_BE_W{1'b0}};
    descriptor[CM_PD_ADDR_LO+:CM_ADDR_W] = pick_addr;
  end

  // A message built in this cycle was allowed in it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_blocked_q <= 1'b0;
    end else begin
      out_blocked_q <= !build && !out_allowed;
    end
  end

  // MESSAGE BEATS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_payload_q <= 1'b0;
      out_index_q   <= {IW{1'b0}};
      out_hot_q     <= {NV{1'b0}};
      out_beat_q    <= {CM_BEAT_W{1'b0}};
      out_data_q    <= 32'd0;
    end else if (build) begin
      out_valid_q   <= 1'b1;
      out_payload_q <= 1'b0;
      out_index_q   <= pick_index;
      out_hot_q     <= pick_hot_q;
      out_beat_q    <= descriptor;
      out_data_q    <= pick_data;
    end else if (out_done || out_withdraw) begin
      out_valid_q   <= 1'b0;
      out_payload_q <= 1'b0;
      out_hot_q     <= {NV{1'b0}};
    end else if (out_take) begin
      out_payload_q <= 1'b1;
      out_beat_q    <= {{(CM_BEAT_W - CM_DW_W) {1'b0}}, out_data_q};
    end
  end

  // FLR PROGRESS
  // FLR withdraws a descriptor not yet taken, but a message whose descriptor
  // was taken must finish on the port, so the FLR of its function waits for
  // its last beat. The arbiter then withdraws it.
  wire [CM_FUNC_W-1:0] out_func = port_func;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_flr_done <= {NF{1'b0}};
    end else begin
      for (i = 0; i < NF; i = i + 1) begin
        msix_flr_done[i] <= ctl_flr_busy[i] && !(out_valid_q && (out_func == i[CM_FUNC_W-1:0]));
      end
    end
  end

  assign msix_txa_valid = out_valid;
  assign msix_txa_sop   = !out_payload_q;
  assign msix_txa_eop   = out_payload_q;
  assign msix_txa_data  = out_beat_q;

  // MESSAGE COUNTS
  // A message counts when it starts on TX. The count of its function is read
  // in that cycle and written back one cycle later, when the increment is the
  // only logic left. Messages start at most every second cycle, so the value
  // read cannot be stale. A count cleared by FLR in the read cycle is read as
  // zero.
  reg count_valid_q;
  reg [NF-1:0] count_hot_q;
  reg [31:0] count_base_q;
  reg [NF-1:0] sent_func_hot;
  wire [CM_FUNC_W-1:0] sent_func = arb_index_q[arb_rd_q][IW-1:1];

  always @(*) begin
    for (i = 0; i < NF; i = i + 1) begin
      sent_func_hot[i] = (sent_func == i[CM_FUNC_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      count_hot_q   <= {NF{1'b0}};
      count_base_q  <= 32'd0;
    end else begin
      count_valid_q <= arb_sent;
      count_hot_q   <= sent_func_hot;
      count_base_q  <= ctl_flr_busy[sent_func] ? 32'd0 : msgs_q[sent_func];
    end
  end

  wire [31:0] count_next = count_base_q + 32'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NF; i = i + 1) begin
        msgs_q[i] <= 32'd0;
      end
    end else begin
      for (i = 0; i < NF; i = i + 1) begin
        if (ctl_flr_busy[i]) begin
          msgs_q[i] <= 32'd0;
        end else if (count_valid_q && count_hot_q[i]) begin
          msgs_q[i] <= count_next;
        end
      end
    end
  end

  // DECODE
  wire func_ok = (rb_func < NF);
  wire hit_msgs = func_ok && (rb_addr == CM_FN_MSGS);
  wire hit_table = func_ok && (rb_addr[15:5] == CM_REGION_MSIX[15:5]);
  wire hit_pba = func_ok && (rb_addr[15:3] == CM_PBA_LO[15:3]);
  wire hit = hit_msgs || hit_table || hit_pba;

  wire [IW-1:0] rb_index = {rb_func, rb_addr[4]};
  wire [1:0] rb_field = rb_addr[3:2];

  // Entry words by their offset inside the entry
  localparam [1:0] FIELD_ADDR_LO = CM_MSIX_ADDR_LO[3:2];
  localparam [1:0] FIELD_ADDR_HI = CM_MSIX_ADDR_HI[3:2];
  localparam [1:0] FIELD_DATA = CM_MSIX_DATA[3:2];
  wire table_write = rb_valid && rb_write && hit_table;

  // BUS READS
  // The field is chosen first, from address bits that settle early, and the
  // vector by an indexed read, which maps to a mux tree rather than a chain.
  reg [31:0] vector_word[0:NV-1];

  always @(*) begin
    for (i = 0; i < NV; i = i + 1) begin
      case (rb_field)
        FIELD_ADDR_LO: vector_word[i] = table_addr_lo_q[i];
        FIELD_ADDR_HI: vector_word[i] = table_addr_hi_q[i];
        FIELD_DATA: vector_word[i] = table_data_q[i];
        default: vector_word[i] = {31'd0, table_mask_q[i]};
      endcase
    end
  end

  wire [31:0] read_vector = (rb_index < NV) ? vector_word[rb_index] : 32'd0;
  wire [31:0] read_msgs = func_ok ? msgs_q[rb_func] : 32'd0;
  wire [CM_MSIX_VECS-1:0] read_pba = func_ok ? pending_q[CM_MSIX_VECS*rb_func+:CM_MSIX_VECS] : {CM_MSIX_VECS{1'b0}};

  // TABLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NV; i = i + 1) begin
        table_addr_lo_q[i] <= 32'd0;
        table_addr_hi_q[i] <= 32'd0;
        table_data_q[i]    <= 32'd0;
      end
      table_mask_q <= {NV{1'b1}};
    end else begin
      for (i = 0; i < NV; i = i + 1) begin
        if (flr_vec[i]) begin
          table_addr_lo_q[i] <= 32'd0;
          table_addr_hi_q[i] <= 32'd0;
          table_data_q[i]    <= 32'd0;
          table_mask_q[i]    <= 1'b1;
        end else if (table_write && (rb_index == i[IW-1:0])) begin
          case (rb_field)
            FIELD_ADDR_LO:
            table_addr_lo_q[i] <= merge(table_addr_lo_q[i], rb_wdata, rb_be) & ~32'd3;
            FIELD_ADDR_HI: table_addr_hi_q[i] <= merge(table_addr_hi_q[i], rb_wdata, rb_be);
            FIELD_DATA: table_data_q[i] <= merge(table_data_q[i], rb_wdata, rb_be);
            default: begin
              if (rb_be[0]) begin
                table_mask_q[i] <= rb_wdata[CM_MSIX_CTRL_MASK];
              end
            end
          endcase
        end
      end
    end
  end

  // READ DATA
  reg [31:0] rdata;

  always @(*) begin
    rdata = 32'd0;
    if (hit_msgs) begin
      rdata = read_msgs;
    end
    if (hit_table) begin
      rdata = read_vector;
    end
    if (hit_pba && !rb_addr[2]) begin
      rdata = {{(32 - CM_MSIX_VECS) {1'b0}}, read_pba};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_rb_hit   <= 1'b0;
      msix_rb_rdata <= 32'd0;
    end else begin
      msix_rb_hit   <= rb_valid && hit;
      msix_rb_rdata <= (rb_valid && hit && !rb_write) ? rdata : 32'd0;
    end
  end

endmodule
