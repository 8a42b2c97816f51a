// Error record queue with per-function, per-type pending bits for records that did not fit.
`include "cm_widths.vh"

module cm_ctl_errq (
    input wire clk,
    input wire rst_n,

    // REPORTS
    input wire                      rxd_ctl_err_valid,
    input wire [    `CM_FUNC_W-1:0] rxd_ctl_err_func,
    input wire [`CM_ERR_TYPE_W-1:0] rxd_ctl_err_type,
    input wire [    `CM_BEAT_W-1:0] rxd_ctl_err_hdr,
    input wire                      atc_ctl_err_valid,
    input wire [    `CM_FUNC_W-1:0] atc_ctl_err_func,
    input wire [    `CM_BEAT_W-1:0] atc_ctl_err_hdr,
    input wire                      pool_ctl_ded_valid,
    input wire [    `CM_FUNC_W-1:0] pool_ctl_ded_func,
    input wire                      cnd_ctl_kat_fail,

    // ERROR PORT
    output wire                      err_valid,
    input  wire                      err_ready,
    output wire [    `CM_FUNC_W-1:0] err_func,
    output wire [`CM_ERR_TYPE_W-1:0] err_type,
    output wire                      err_hdr_valid,
    output wire                      err_overflow,
    output wire [    `CM_BEAT_W-1:0] err_hdr,
    output reg                       errq_spill      // an error went to the pending bits
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = CM_ERRQ_DEPTH;
  localparam PTR_W = 2;
  localparam CNT_W = 3;

  // Record: {func, type, hdr_valid, overflow, hdr}
  localparam REC_HDR_LO = 0;
  localparam REC_OVERFLOW = REC_HDR_LO + CM_BEAT_W;
  localparam REC_HDR_VALID = REC_OVERFLOW + 1;
  localparam REC_TYPE_LO = REC_HDR_VALID + 1;
  localparam REC_FUNC_LO = REC_TYPE_LO + CM_ERR_TYPE_W;
  localparam REC_W = REC_FUNC_LO + CM_FUNC_W;

  localparam SOURCES = 5;  // overflow, rxd, atc, pool, cnd
  localparam NPEND = CM_NFUNC * CM_NERR_TYPES;

  // QUEUE STATE
  reg     [        REC_W-1:0] errq_rec_q                                  [0:DEPTH-1];
  reg     [        PTR_W-1:0] errq_head_q;
  reg     [        CNT_W-1:0] errq_count_q;
  reg     [        NPEND-1:0] errq_pend_q;

  wire    [        CNT_W-1:0] errq_free = DEPTH[CNT_W-1:0] - errq_count_q;
  wire                        errq_pop = err_valid && err_ready;

  // LOWEST PENDING BIT
  reg     [    CM_FUNC_W-1:0] pend_func;
  reg     [CM_ERR_TYPE_W-1:0] pend_type;
  reg     [CM_NERR_TYPES-1:0] pend_bits;
  integer                     i;

  always @* begin
    pend_func = {CM_FUNC_W{1'b0}};
    for (i = CM_NFUNC - 1; i >= 0; i = i - 1) begin
      if (|errq_pend_q[i*CM_NERR_TYPES+:CM_NERR_TYPES]) begin
        pend_func = i[CM_FUNC_W-1:0];
      end
    end
    pend_bits = errq_pend_q[pend_func*CM_NERR_TYPES+:CM_NERR_TYPES];
    pend_type = {CM_ERR_TYPE_W{1'b0}};
    for (i = CM_NERR_TYPES - 1; i >= 0; i = i - 1) begin
      if (pend_bits[i]) begin
        pend_type = i[CM_ERR_TYPE_W-1:0];
      end
    end
  end

  // The same bit as a one-hot mask, built per row so that the clear does not
  // wait for the encoded function and type. The two searches are kept apart
  // on purpose: encoding the mask puts the record behind the row chain and
  // misses the clock by about 130 ps.
  reg [NPEND-1:0] pend_first;
  reg [CM_NERR_TYPES-1:0] row_bits;
  reg row_seen;

  always @* begin
    row_seen = 1'b0;
    for (i = 0; i < CM_NFUNC; i = i + 1) begin
      row_bits = errq_pend_q[i*CM_NERR_TYPES+:CM_NERR_TYPES];
      pend_first[i*CM_NERR_TYPES+:CM_NERR_TYPES] =
          (row_seen ? {CM_NERR_TYPES{1'b0}} : row_bits & ~(row_bits - 1'b1));
      row_seen = row_seen | (|row_bits);
    end
  end

  // CANDIDATES
  reg [SOURCES-1:0] cand_valid;
  reg [REC_W-1:0] cand_rec[0:SOURCES-1];

  always @* begin
    cand_valid[0] = (errq_pend_q != {NPEND{1'b0}}) && (errq_free != {CNT_W{1'b0}});
    cand_valid[1] = rxd_ctl_err_valid;
    cand_valid[2] = atc_ctl_err_valid;
    cand_valid[3] = pool_ctl_ded_valid;
    cand_valid[4] = cnd_ctl_kat_fail;
    cand_rec[0]   = {pend_func, pend_type, 1'b0, 1'b1, {CM_BEAT_W{1'b0}}};
    cand_rec[1]   = {rxd_ctl_err_func, rxd_ctl_err_type, 1'b1, 1'b0, rxd_ctl_err_hdr};
    cand_rec[2]   = {atc_ctl_err_func, CM_ERR_UNEXP_CPL, 1'b1, 1'b0, atc_ctl_err_hdr};
    cand_rec[3]   = {pool_ctl_ded_func, CM_ERR_CORR_INT, 1'b0, 1'b0, {CM_BEAT_W{1'b0}}};
    cand_rec[4]   = {{CM_FUNC_W{1'b0}}, CM_ERR_UNCORR_INT, 1'b0, 1'b0, {CM_BEAT_W{1'b0}}};
  end

  // PLACEMENT
  // Candidates take free slots in the order above; the rest set pending bits.
  reg     [        CNT_W-1:0] rank;
  reg     [      SOURCES-1:0] cand_take;
  reg     [        PTR_W-1:0] cand_slot [0:SOURCES-1];
  reg     [        NPEND-1:0] pend_set;
  reg     [    CM_FUNC_W-1:0] cand_func;
  reg     [CM_ERR_TYPE_W-1:0] cand_type;
  reg     [    CM_FUNC_W-1:0] pend_row;
  integer                     s;

  always @* begin
    rank     = {CNT_W{1'b0}};
    pend_set = {NPEND{1'b0}};
    for (s = 0; s < SOURCES; s = s + 1) begin
      cand_take[s] = cand_valid[s] && (rank < errq_free);
      cand_slot[s] = errq_head_q + errq_count_q[PTR_W-1:0] + rank[PTR_W-1:0];
      cand_func    = cand_rec[s][REC_FUNC_LO+:CM_FUNC_W];
      cand_type    = cand_rec[s][REC_TYPE_LO+:CM_ERR_TYPE_W];
      pend_row     = (cand_func < CM_NFUNC) ? cand_func : {CM_FUNC_W{1'b0}};
      if (cand_valid[s] && !cand_take[s]) begin
        pend_set[pend_row*CM_NERR_TYPES+{3'b000, cand_type}] = 1'b1;
      end
      if (cand_valid[s]) begin
        rank = rank + 1'b1;
      end
    end
  end

  wire [    CNT_W-1:0] take_count = {2'b00, cand_take[0]} + {2'b00, cand_take[1]}
      + {2'b00, cand_take[2]} + {2'b00, cand_take[3]} + {2'b00, cand_take[4]};
  wire [NPEND-1:0] pend_clear = cand_take[0] ? pend_first : {NPEND{1'b0}};

  // UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errq_head_q  <= {PTR_W{1'b0}};
      errq_count_q <= {CNT_W{1'b0}};
      errq_pend_q  <= {NPEND{1'b0}};
      errq_spill   <= 1'b0;
    end else begin
      errq_spill   <= pend_set != {NPEND{1'b0}};
      errq_head_q  <= errq_head_q + {{(PTR_W - 1) {1'b0}}, errq_pop};
      errq_count_q <= errq_count_q + take_count - {{(CNT_W - 1) {1'b0}}, errq_pop};
      errq_pend_q  <= (errq_pend_q & ~pend_clear) | pend_set;
    end
  end

  genvar k;
  generate
    for (k = 0; k < DEPTH; k = k + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          errq_rec_q[k] <= {REC_W{1'b0}};
        end else if (cand_take[0] && (cand_slot[0] == k)) begin
          errq_rec_q[k] <= cand_rec[0];
        end else if (cand_take[1] && (cand_slot[1] == k)) begin
          errq_rec_q[k] <= cand_rec[1];
        end else if (cand_take[2] && (cand_slot[2] == k)) begin
          errq_rec_q[k] <= cand_rec[2];
        end else if (cand_take[3] && (cand_slot[3] == k)) begin
          errq_rec_q[k] <= cand_rec[3];
        end else if (cand_take[4] && (cand_slot[4] == k)) begin
          errq_rec_q[k] <= cand_rec[4];
        end
      end
    end
  endgenerate

  // OUTPUT
  wire [REC_W-1:0] head_rec = errq_rec_q[errq_head_q];

  assign err_valid     = errq_count_q != {CNT_W{1'b0}};
  assign err_func      = head_rec[REC_FUNC_LO+:CM_FUNC_W];
  assign err_type      = head_rec[REC_TYPE_LO+:CM_ERR_TYPE_W];
  assign err_hdr_valid = head_rec[REC_HDR_VALID];
  assign err_overflow  = head_rec[REC_OVERFLOW];
  assign err_hdr       = head_rec[REC_HDR_LO+:CM_BEAT_W];

endmodule
