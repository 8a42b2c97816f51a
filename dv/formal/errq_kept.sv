`include "cm_formal_ref.svh"

module prove_errq_kept (
    input wire         clk,
    input wire         rst_n,
    input wire         rxd_ctl_err_valid,
    input wire [  5:0] rxd_ctl_err_func,
    input wire [  2:0] rxd_ctl_err_type,
    input wire [127:0] rxd_ctl_err_hdr,
    input wire         atc_ctl_err_valid,
    input wire [  5:0] atc_ctl_err_func,
    input wire [127:0] atc_ctl_err_hdr,
    input wire         pool_ctl_ded_valid,
    input wire [  5:0] pool_ctl_ded_func,
    input wire         cnd_ctl_kat_fail,
    input wire         err_ready
);

  localparam REC_W = 139;  // {func, type, hdr_valid, overflow, hdr}

  wire         err_valid;
  wire [  5:0] err_func;
  wire [  2:0] err_type;
  wire         err_hdr_valid;
  wire         err_overflow;
  wire [127:0] err_hdr;
  wire         errq_spill;

  cm_ctl_errq dut (
      .clk(clk),
      .rst_n(rst_n),
      .rxd_ctl_err_valid(rxd_ctl_err_valid),
      .rxd_ctl_err_func(rxd_ctl_err_func),
      .rxd_ctl_err_type(rxd_ctl_err_type),
      .rxd_ctl_err_hdr(rxd_ctl_err_hdr),
      .atc_ctl_err_valid(atc_ctl_err_valid),
      .atc_ctl_err_func(atc_ctl_err_func),
      .atc_ctl_err_hdr(atc_ctl_err_hdr),
      .pool_ctl_ded_valid(pool_ctl_ded_valid),
      .pool_ctl_ded_func(pool_ctl_ded_func),
      .cnd_ctl_kat_fail(cnd_ctl_kat_fail),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err_func(err_func),
      .err_type(err_type),
      .err_hdr_valid(err_hdr_valid),
      .err_overflow(err_overflow),
      .err_hdr(err_hdr),
      .errq_spill(errq_spill)
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // RX decode raises types 0 to 3 only.
  always @(*) begin
    if (rxd_ctl_err_valid) begin
      assume (rxd_ctl_err_type <= 3'd3);
    end
  end

  `include "cm_formal_errq_ref.svh"

  // PROPERTIES
  // The error port shows the reference head. The queue state is also held
  // equal to the reference slot for slot, so that the one assertion is
  // inductive on its own.
  wire [REC_W-1:0] head_rec = {err_func, err_type, err_hdr_valid, err_overflow, err_hdr};
  wire port_match = err_valid == ref_valid && (!ref_valid || head_rec == ref_head_rec);
  wire state_match = ref_count_q <= 3'd4 && dut.errq_head_q == ref_head_q &&
      dut.errq_count_q == ref_count_q && dut.errq_pend_q == ref_pend_q &&
      dut.errq_rec_q[0] == ref_rec_flat[0+:REC_W] &&
      dut.errq_rec_q[1] == ref_rec_flat[REC_W+:REC_W] &&
      dut.errq_rec_q[2] == ref_rec_flat[2*REC_W+:REC_W] &&
      dut.errq_rec_q[3] == ref_rec_flat[3*REC_W+:REC_W];

  always @(posedge clk) begin
    if (rst_n) begin
      errq_kept : assert (port_match && state_match);
    end
  end

endmodule
