// Block issue: active contexts of lanes U and O, raw self-test blocks and the response FIFO credit.
`include "cm_drbg_widths.vh"

module cm_dseq_issue (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`CM_DRBG_NFUNC-1:0] flr_req,

    // SHADOW CONTEXTS, LANE U
    output wire                        take_u,
    input  wire                        sh_u_valid,
    input  wire [ `CM_DRBG_INST_W-1:0] sh_u_instance,
    input  wire [ `CM_DSEQ_KIND_W-1:0] sh_u_kind,
    input  wire [  `CM_DRBG_TAG_W-1:0] sh_u_tag,
    input  wire [  `CM_DRBG_KEY_W-1:0] sh_u_key,
    input  wire [`CM_DRBG_BLOCK_W-1:0] sh_u_v,
    input  wire [ `CM_DRBG_SEED_W-1:0] sh_u_data,

    // SHADOW CONTEXTS, LANE O
    output wire                         take_o,
    input  wire                         sh_o_valid,
    input  wire [  `CM_DRBG_INST_W-1:0] sh_o_instance,
    input  wire [  `CM_DSEQ_KIND_W-1:0] sh_o_kind,
    input  wire [   `CM_DRBG_TAG_W-1:0] sh_o_tag,
    input  wire [ `CM_DRBG_COUNT_W-1:0] sh_o_count,
    input  wire [`CM_DRBG_STATUS_W-1:0] sh_o_status,
    input  wire [   `CM_DRBG_KEY_W-1:0] sh_o_key,
    input  wire [ `CM_DRBG_BLOCK_W-1:0] sh_o_v,
    input  wire [  `CM_DRBG_SEED_W-1:0] sh_o_data,

    // RAW SELF-TEST BLOCKS
    input  wire                        dkat_dseq_valid,
    output wire                        dseq_dkat_ready,
    input  wire [  `CM_DRBG_KEY_W-1:0] dkat_dseq_key,
    input  wire [`CM_DRBG_BLOCK_W-1:0] dkat_dseq_block,

    // CREDITS
    input wire drsp_dseq_free,
    input wire credit_back,     // output item dropped at the pipeline output

    // PIPELINE INPUT
    output reg                         issue_valid_q,
    output reg [   `CM_DRBG_KEY_W-1:0] issue_key_q,
    output reg [ `CM_DRBG_BLOCK_W-1:0] issue_block_q,
    output reg [  `CM_DRBG_INST_W-1:0] issue_instance_q,
    output reg                         issue_lane_q,
    output reg [  `CM_DSEQ_ITEM_W-1:0] issue_item_q,
    output reg [                  1:0] issue_index_q,
    output reg                         issue_last_q,
    output reg [   `CM_DRBG_TAG_W-1:0] issue_tag_q,
    output reg [`CM_DRBG_STATUS_W-1:0] issue_status_q,
    output reg [  `CM_DSEQ_KIND_W-1:0] issue_kind_q,
    output reg [ `CM_DRBG_BLOCK_W-1:0] issue_data_q,

    // OCCUPANCY
    output wire                       issue_valid,
    output wire [`CM_DRBG_INST_W-1:0] issue_instance,
    output wire                       busy
);

  // The shared include holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = CM_DRBG_NINST;
  localparam BW = CM_DRBG_BLOCK_W;
  localparam LO_W = 32;  // counter half that increments in one cycle
  localparam HI_W = BW - LO_W;
  localparam HI_BYTES = HI_W / 8;

  wire [N-1:0] flr = {1'b0, flr_req};

  // ACTIVE CONTEXT, LANE U
  reg u_valid_q;
  reg [CM_DRBG_INST_W-1:0] u_instance_q;
  reg [CM_DSEQ_KIND_W-1:0] u_kind_q;
  reg [CM_DRBG_TAG_W-1:0] u_tag_q;
  reg [CM_DRBG_KEY_W-1:0] u_key_q;
  reg [LO_W-1:0] u_lo_q;
  reg [HI_W-1:0] u_hi_q;
  reg [HI_BYTES-1:0] u_ones_q;
  reg [HI_W-1:0] u_hi_inc_q;  // u_hi_q + 1, two cycles late
  reg [1:0] u_fresh_q;  // first two cycles after a take
  reg [CM_DRBG_SEED_W-1:0] u_data_q;
  reg [1:0] u_index_q;

  // ACTIVE CONTEXT, LANE O
  reg o_valid_q;
  reg [CM_DRBG_INST_W-1:0] o_instance_q;
  reg [CM_DSEQ_KIND_W-1:0] o_kind_q;
  reg [CM_DRBG_TAG_W-1:0] o_tag_q;
  reg [CM_DRBG_COUNT_W-1:0] o_left_q;  // output blocks still to issue
  reg [CM_DRBG_STATUS_W-1:0] o_status_q;
  reg [CM_DRBG_KEY_W-1:0] o_key_q;
  reg [LO_W-1:0] o_lo_q;
  reg [HI_W-1:0] o_hi_q;
  reg [HI_BYTES-1:0] o_ones_q;
  reg [HI_W-1:0] o_hi_inc_q;
  reg [1:0] o_fresh_q;
  reg [CM_DRBG_SEED_W-1:0] o_data_q;
  reg [1:0] o_index_q;

  reg [CM_DSEQ_CREDIT_W-1:0] credit_q;

  // The high half's increment takes two register stages: the all-ones flag
  // of each byte, then the sum. Left as one adder, synthesis builds a chain
  // of about 35 gates here.
  function [HI_BYTES-1:0] byte_ones;
    input [HI_W-1:0] value;
    integer b;
    begin
      for (b = 0; b < HI_BYTES; b = b + 1) begin
        byte_ones[b] = &value[8*b+:8];
      end
    end
  endfunction

  function [HI_W-1:0] hi_increment;
    input [HI_W-1:0] value;
    input [HI_BYTES-1:0] ones;
    reg carry;
    integer b;
    integer j;
    begin
      carry = 1'b1;
      for (b = 0; b < HI_BYTES; b = b + 1) begin
        for (j = 0; j < 8; j = j + 1) begin
          hi_increment[8*b+j] = value[8*b+j] ^ (carry & (&(value[8*b+:8] | (8'hff << j))));
        end
        carry = carry & ones[b];
      end
    end
  endfunction

  // SLOT
  // Lane U goes first, except against the three update blocks that end a
  // generate in lane O, so a run of update passes cannot hold back the end of
  // a command. A raw block takes lane U when no pass holds it, and lane O
  // issues an output item only against a FIFO credit.
  wire u_flr = flr[u_instance_q];
  wire o_flr = flr[o_instance_q];
  wire o_status = o_kind_q == CM_DSEQ_PK_STATUS;
  wire o_item = o_status || o_left_q != {CM_DRBG_COUNT_W{1'b0}};
  wire has_credit = credit_q != {CM_DSEQ_CREDIT_W{1'b0}};

  // COUNTER
  // Every block of a pass encrypts the next counter value. The low half
  // counts in one cycle, and the high half takes its registered increment on
  // a carry. That increment lags a take by two cycles, so a carry in the
  // first two cycles of a pass waits. After a carry the next one is at least
  // 2^32 blocks away.
  wire u_carry = &u_lo_q;
  wire o_carry = &o_lo_q;
  wire [BW-1:0] u_v_next = {u_carry ? u_hi_inc_q : u_hi_q, u_lo_q + 1'b1};
  wire [BW-1:0] o_v_next = {o_carry ? o_hi_inc_q : o_hi_q, o_lo_q + 1'b1};
  wire u_hold = u_carry && (|u_fresh_q);
  wire o_hold = o_carry && (|o_fresh_q);

  // Lane U yields to a trailing update even when an FLR of lane O's
  // instance stops it, which costs one cycle and keeps the FLR mux off the
  // lane U path.
  wire o_trail = o_valid_q && !o_item && !o_hold;
  wire u_go = u_valid_q && !u_flr && !u_hold && !o_trail;
  wire raw_go = !u_valid_q && dkat_dseq_valid;
  wire o_go = o_valid_q && !o_flr && !o_hold && !raw_go && (o_trail || (!u_valid_q && has_credit));

  wire u_end = u_go && u_index_q == 2'd2;
  wire o_end = o_go && (o_status || (!o_item && o_index_q == 2'd2));
  wire u_free = !u_valid_q || u_end || u_flr;
  wire o_free = !o_valid_q || o_end || o_flr;

  assign take_u = u_free && sh_u_valid && !flr[sh_u_instance];
  assign take_o = o_free && sh_o_valid && !flr[sh_o_instance];
  assign dseq_dkat_ready = !u_valid_q;

  // LANE U
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_valid_q    <= 1'b0;
      u_instance_q <= {CM_DRBG_INST_W{1'b0}};
      u_index_q    <= 2'd0;
      u_fresh_q    <= 2'b00;
    end else begin
      u_fresh_q <= {u_fresh_q[0], take_u};
      if (take_u) begin
        u_valid_q    <= 1'b1;
        u_instance_q <= sh_u_instance;
        u_index_q    <= 2'd0;
      end else if (u_free) begin
        u_valid_q <= 1'b0;
      end else if (u_go) begin
        u_index_q <= u_index_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_u) begin
      u_kind_q <= sh_u_kind;
      u_tag_q  <= sh_u_tag;
      u_key_q  <= sh_u_key;
      u_lo_q   <= sh_u_v[LO_W-1:0];
      u_hi_q   <= sh_u_v[BW-1:LO_W];
      u_data_q <= sh_u_data;
    end else if (u_go) begin
      u_lo_q <= u_v_next[LO_W-1:0];
      u_hi_q <= u_v_next[BW-1:LO_W];
    end
    u_ones_q   <= byte_ones(u_hi_q);
    u_hi_inc_q <= hi_increment(u_hi_q, u_ones_q);
  end

  // LANE O
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o_valid_q    <= 1'b0;
      o_instance_q <= {CM_DRBG_INST_W{1'b0}};
      o_kind_q     <= CM_DSEQ_PK_STATUS;
      o_left_q     <= {CM_DRBG_COUNT_W{1'b0}};
      o_index_q    <= 2'd0;
      o_fresh_q    <= 2'b00;
    end else begin
      o_fresh_q <= {o_fresh_q[0], take_o};
      if (take_o) begin
        o_valid_q    <= 1'b1;
        o_instance_q <= sh_o_instance;
        o_kind_q     <= sh_o_kind;
        o_left_q     <= sh_o_kind == CM_DSEQ_PK_STATUS ? {CM_DRBG_COUNT_W{1'b0}} : sh_o_count;
        o_index_q    <= 2'd0;
      end else if (o_free) begin
        o_valid_q <= 1'b0;
      end else if (o_go) begin
        if (o_item) begin
          o_left_q <= o_left_q - 1'b1;
        end else begin
          o_index_q <= o_index_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take_o) begin
      o_tag_q    <= sh_o_tag;
      o_status_q <= sh_o_status;
      o_key_q    <= sh_o_key;
      o_lo_q     <= sh_o_v[LO_W-1:0];
      o_hi_q     <= sh_o_v[BW-1:LO_W];
      o_data_q   <= sh_o_data;
    end else if (o_go) begin
      o_lo_q <= o_v_next[LO_W-1:0];
      o_hi_q <= o_v_next[BW-1:LO_W];
    end
    o_ones_q   <= byte_ones(o_hi_q);
    o_hi_inc_q <= hi_increment(o_hi_q, o_ones_q);
  end

  // CREDIT
  wire credit_take = o_go && o_item;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CM_DRBG_FIFO_DEPTH[CM_DSEQ_CREDIT_W-1:0];
    end else begin
      credit_q <= credit_q - {{(CM_DSEQ_CREDIT_W - 1) {1'b0}}, credit_take} +
                  {{(CM_DSEQ_CREDIT_W - 1) {1'b0}}, drsp_dseq_free} +
                  {{(CM_DSEQ_CREDIT_W - 1) {1'b0}}, credit_back};
    end
  end

  // PIPELINE INPUT
  wire [BW-1:0] u_slice = u_index_q == 2'd0 ? u_data_q[3*BW-1:2*BW] :
                          u_index_q == 2'd1 ? u_data_q[2*BW-1:BW] : u_data_q[BW-1:0];
  wire [BW-1:0] o_slice = o_index_q == 2'd0 ? o_data_q[3*BW-1:2*BW] :
                          o_index_q == 2'd1 ? o_data_q[2*BW-1:BW] : o_data_q[BW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= u_go || raw_go || o_go;
    end
  end

  // A status item carries no key or counter value into the pipeline.
  always @(posedge clk) begin
    if (u_go) begin
      issue_key_q      <= u_key_q;
      issue_block_q    <= u_v_next;
      issue_instance_q <= u_instance_q;
      issue_lane_q     <= 1'b0;
      issue_item_q     <= CM_DSEQ_IT_UPD;
      issue_index_q    <= u_index_q;
      issue_last_q     <= 1'b0;
      issue_tag_q      <= u_tag_q;
      issue_status_q   <= CM_DRBG_ST_OK;
      issue_kind_q     <= u_kind_q;
      issue_data_q     <= u_slice;
    end else if (raw_go) begin
      issue_key_q      <= dkat_dseq_key;
      issue_block_q    <= dkat_dseq_block;
      issue_instance_q <= CM_DRBG_KAT_INST[CM_DRBG_INST_W-1:0];
      issue_lane_q     <= 1'b0;
      issue_item_q     <= CM_DSEQ_IT_RAW;
      issue_index_q    <= 2'd0;
      issue_last_q     <= 1'b0;
      issue_tag_q      <= {CM_DRBG_TAG_W{1'b0}};
      issue_status_q   <= CM_DRBG_ST_OK;
      issue_kind_q     <= CM_DSEQ_PK_STATUS;
      issue_data_q     <= {BW{1'b0}};
    end else if (o_go) begin
      issue_key_q      <= o_status ? {CM_DRBG_KEY_W{1'b0}} : o_key_q;
      issue_block_q    <= o_status ? {BW{1'b0}} : o_v_next;
      issue_instance_q <= o_instance_q;
      issue_lane_q     <= 1'b1;
      issue_item_q     <= o_status ? CM_DSEQ_IT_STATUS : o_item ? CM_DSEQ_IT_OUT : CM_DSEQ_IT_UPD;
      issue_index_q    <= o_index_q;
      issue_last_q     <= o_status || o_left_q == {{(CM_DRBG_COUNT_W - 1) {1'b0}}, 1'b1};
      issue_tag_q      <= o_tag_q;
      issue_status_q   <= o_status ? o_status_q : CM_DRBG_ST_OK;
      issue_kind_q     <= o_kind_q;
      issue_data_q     <= o_item ? {BW{1'b0}} : o_slice;
    end
  end

  assign issue_valid = u_go || raw_go || o_go;
  assign issue_instance = u_go ? u_instance_q : raw_go ? CM_DRBG_KAT_INST[CM_DRBG_INST_W-1:0] :
                          o_instance_q;
  assign busy = u_valid_q || o_valid_q;

endmodule
