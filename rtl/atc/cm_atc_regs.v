// Translation cache registers: timeout and statistics in the PF global page.
module cm_atc_regs (
    input wire clk,
    input wire rst_n,

    input  wire        rb_valid,
    input  wire        rb_write,
    // Only ATC_TIMEOUT bits 19:0 are writable.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] rb_wdata,
    input  wire [ 3:0] rb_be,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 5:0] rb_func,
    input  wire [15:0] rb_addr,
    output reg         atc_rb_hit,
    output reg  [31:0] atc_rb_rdata,

    input wire pf_flr,  // PF in FLR

    // one-cycle events
    input wire ev_req,
    input wire ev_miss,
    input wire ev_fault,
    input wire ev_inval,
    input wire ev_unexp,
    input wire ev_sweep,

    output wire [19:0] timeout
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TW = CM_ATC_TIMEOUT_W;
  localparam [TW-1:0] TIMEOUT_MIN = CM_ATC_TIMEOUT_MIN;
  localparam [TW-1:0] TIMEOUT_DEF = CM_ATC_TIMEOUT_DEF;

  reg [TW-1:0] timeout_q;
  reg [  31:0] reqs_q;
  reg [  31:0] misses_q;
  reg [  31:0] faults_q;
  reg [  31:0] invals_q;
  reg [  31:0] unexp_q;
  reg [  31:0] sweeps_q;

  assign timeout = timeout_q;

  // DECODE
  wire pf = (rb_func == 6'd0);
  wire hit_timeout = pf && (rb_addr == CM_ATC_TIMEOUT);
  wire hit_reqs = pf && (rb_addr == CM_ATC_REQS);
  wire hit_misses = pf && (rb_addr == CM_ATC_MISSES);
  wire hit_faults = pf && (rb_addr == CM_ATC_FAULTS);
  wire hit_invals = pf && (rb_addr == CM_ATC_INVALS);
  wire hit_unexp = pf && (rb_addr == CM_ATC_UNEXP);
  wire hit_sweeps = pf && (rb_addr == CM_ATC_SWEEPS);
  wire hit = hit_timeout | hit_reqs | hit_misses | hit_faults | hit_invals | hit_unexp | hit_sweeps;

  // TIMEOUT WRITE
  // Bytes without their enable keep the stored value, and the merged value
  // is then held at the minimum.
  wire [31:0] timeout_word = {{(32 - TW) {1'b0}}, timeout_q};
  wire [TW-1:0] merged_field;

  genvar g;
  generate
    for (g = 0; g < TW; g = g + 1) begin : g_bit
      assign merged_field[g] = rb_be[g/8] ? rb_wdata[g] : timeout_q[g];
    end
  endgenerate

  wire [TW-1:0] timeout_value = (merged_field < TIMEOUT_MIN) ? TIMEOUT_MIN : merged_field;
  wire timeout_write = rb_valid && rb_write && hit_timeout;

  // EVENTS
  reg ev_req_q;
  reg ev_miss_q;
  reg ev_fault_q;
  reg ev_inval_q;
  reg ev_unexp_q;
  reg ev_sweep_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_req_q   <= 1'b0;
      ev_miss_q  <= 1'b0;
      ev_fault_q <= 1'b0;
      ev_inval_q <= 1'b0;
      ev_unexp_q <= 1'b0;
      ev_sweep_q <= 1'b0;
    end else begin
      ev_req_q   <= ev_req;
      ev_miss_q  <= ev_miss;
      ev_fault_q <= ev_fault;
      ev_inval_q <= ev_inval;
      ev_unexp_q <= ev_unexp;
      ev_sweep_q <= ev_sweep;
    end
  end

  // REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= TIMEOUT_DEF;
      reqs_q    <= 32'd0;
      misses_q  <= 32'd0;
      faults_q  <= 32'd0;
      invals_q  <= 32'd0;
      unexp_q   <= 32'd0;
      sweeps_q  <= 32'd0;
    end else if (pf_flr) begin
      timeout_q <= TIMEOUT_DEF;
      reqs_q    <= 32'd0;
      misses_q  <= 32'd0;
      faults_q  <= 32'd0;
      invals_q  <= 32'd0;
      unexp_q   <= 32'd0;
      sweeps_q  <= 32'd0;
    end else begin
      if (timeout_write) begin
        timeout_q <= timeout_value;
      end
      if (ev_req_q) begin
        reqs_q <= reqs_q + 32'd1;
      end
      if (ev_miss_q) begin
        misses_q <= misses_q + 32'd1;
      end
      if (ev_fault_q) begin
        faults_q <= faults_q + 32'd1;
      end
      if (ev_inval_q) begin
        invals_q <= invals_q + 32'd1;
      end
      if (ev_unexp_q) begin
        unexp_q <= unexp_q + 32'd1;
      end
      if (ev_sweep_q) begin
        sweeps_q <= sweeps_q + 32'd1;
      end
    end
  end

  // READ DATA
  reg [31:0] rdata;

  always @(*) begin
    rdata = 32'd0;
    if (hit_timeout) begin
      rdata = timeout_word;
    end
    if (hit_reqs) begin
      rdata = reqs_q;
    end
    if (hit_misses) begin
      rdata = misses_q;
    end
    if (hit_faults) begin
      rdata = faults_q;
    end
    if (hit_invals) begin
      rdata = invals_q;
    end
    if (hit_unexp) begin
      rdata = unexp_q;
    end
    if (hit_sweeps) begin
      rdata = sweeps_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atc_rb_hit   <= 1'b0;
      atc_rb_rdata <= 32'd0;
    end else begin
      atc_rb_hit   <= rb_valid && hit;
      atc_rb_rdata <= (rb_valid && hit && !rb_write) ? rdata : 32'd0;
    end
  end

endmodule
