// Conditioner registers in the PF global space.
`include "cm_widths.vh"

module cm_cnd_regs (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  rb_valid,
    input  wire                  rb_write,
    input  wire [`CM_FUNC_W-1:0] rb_func,
    input  wire [          15:0] rb_addr,
    input  wire [          31:0] rb_wdata,
    // Only CND_CTRL bit 0 is writable, so byte lanes 1 to 3 carry nothing.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           3:0] rb_be,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                   cnd_rb_hit,
    output reg  [          31:0] cnd_rb_rdata,
    input  wire                  kat_busy,
    input  wire                  kat_pass,
    input  wire                  kat_fail,
    input  wire                  enabled,
    input  wire                  digest_inc,
    input  wire                  qdrop_inc,
    output wire                  kat_run
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  /* verilator lint_off UNUSEDPARAM */
  // The shared include file holds more fields than one module uses.
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg  [31:0] digests_q;
  reg  [31:0] qdrops_q;
  reg         digest_inc_q;  // counters lag their events by a cycle
  reg         qdrop_inc_q;

  // DECODE
  wire        sel_ctrl;
  wire        sel_status;
  wire        sel_digests;
  wire        sel_qdrops;
  wire        hit;
  reg  [31:0] read_data;

  assign sel_ctrl = (rb_addr == CM_CND_CTRL);
  assign sel_status = (rb_addr == CM_CND_STATUS);
  assign sel_digests = (rb_addr == CM_CND_DIGESTS);
  assign sel_qdrops = (rb_addr == CM_CND_QDROPS);
  assign hit         = rb_valid && (rb_func == {CM_FUNC_W{1'b0}}) &&
                       (sel_ctrl || sel_status || sel_digests || sel_qdrops);

  assign kat_run = hit && rb_write && sel_ctrl && rb_be[0] && rb_wdata[CM_CND_CTRL_KAT_RUN];

  always @(*) begin
    read_data = 32'h0;
    if (sel_status) begin
      read_data[CM_CND_ST_KAT_BUSY] = kat_busy;
      read_data[CM_CND_ST_KAT_PASS] = kat_pass;
      read_data[CM_CND_ST_KAT_FAIL] = kat_fail;
      read_data[CM_CND_ST_ENABLED]  = enabled;
    end
    if (sel_digests) begin
      read_data = digests_q;
    end
    if (sel_qdrops) begin
      read_data = qdrops_q;
    end
  end

  // READ RESPONSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnd_rb_hit   <= 1'b0;
      cnd_rb_rdata <= 32'h0;
    end else begin
      cnd_rb_hit   <= hit;
      cnd_rb_rdata <= (hit && !rb_write) ? read_data : 32'h0;
    end
  end

  // COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      digests_q    <= 32'h0;
      qdrops_q     <= 32'h0;
      digest_inc_q <= 1'b0;
      qdrop_inc_q  <= 1'b0;
    end else begin
      digest_inc_q <= digest_inc;
      qdrop_inc_q  <= qdrop_inc;
      if (digest_inc_q) begin
        digests_q <= digests_q + 32'h1;
      end
      if (qdrop_inc_q) begin
        qdrops_q <= qdrops_q + 32'h1;
      end
    end
  end

endmodule
