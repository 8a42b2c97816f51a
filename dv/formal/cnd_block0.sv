module prove_cnd_block0 (
    input wire          clk,
    input wire          rst_n,
    input wire          rb_valid,
    input wire          rb_write,
    input wire [   5:0] rb_func,
    input wire [  15:0] rb_addr,
    input wire [  31:0] rb_wdata,
    input wire [   3:0] rb_be,
    input wire [   3:0] sfe_cnd_blk_valid,
    input wire [   3:0] sfe_cnd_blk_last,
    input wire [   7:0] sfe_cnd_blk_slot,
    input wire [  31:0] sfe_cnd_blk_seq,
    input wire [2047:0] sfe_cnd_blk_data,
    input wire [  15:0] sfe_cnd_quar,
    input wire          pool_cnd_ready
);

  wire         cnd_rb_hit;
  wire [ 31:0] cnd_rb_rdata;
  wire [  3:0] cnd_sfe_blk_take;
  wire         cnd_sfe_rel_valid;
  wire [  1:0] cnd_sfe_rel_src;
  wire [  1:0] cnd_sfe_rel_slot;
  wire         cnd_pool_valid;
  wire [255:0] cnd_pool_digest;
  wire [  1:0] cnd_pool_src;
  wire         cnd_kat_ok;
  wire         cnd_ctl_kat_fail;

  cm_cnd dut (
      .clk(clk),
      .rst_n(rst_n),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .cnd_rb_hit(cnd_rb_hit),
      .cnd_rb_rdata(cnd_rb_rdata),
      .sfe_cnd_blk_valid(sfe_cnd_blk_valid),
      .sfe_cnd_blk_last(sfe_cnd_blk_last),
      .sfe_cnd_blk_slot(sfe_cnd_blk_slot),
      .sfe_cnd_blk_seq(sfe_cnd_blk_seq),
      .sfe_cnd_blk_data(sfe_cnd_blk_data),
      .cnd_sfe_blk_take(cnd_sfe_blk_take),
      .sfe_cnd_quar(sfe_cnd_quar),
      .cnd_sfe_rel_valid(cnd_sfe_rel_valid),
      .cnd_sfe_rel_src(cnd_sfe_rel_src),
      .cnd_sfe_rel_slot(cnd_sfe_rel_slot),
      .cnd_pool_valid(cnd_pool_valid),
      .pool_cnd_ready(pool_cnd_ready),
      .cnd_pool_digest(cnd_pool_digest),
      .cnd_pool_src(cnd_pool_src),
      .cnd_kat_ok(cnd_kat_ok),
      .cnd_ctl_kat_fail(cnd_ctl_kat_fail)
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

  // BLOCK 0 IN A CONTEXT
  // The source inputs are left free, so any order of hand-over is covered.
  wire [3:0] busy0 = dut.ctx_b0_busy[0];
  wire [3:0] busy1 = dut.ctx_b0_busy[1];
  wire [3:0] mid_held = dut.u_pick.mid_valid_q;

  always @(posedge clk) begin
    if (rst_n) begin
      cnd_block0_once : assert ((busy0 & busy1) == 4'b0000);
      cnd_block0_mid_free : assert (((busy0 | busy1) & mid_held) == 4'b0000);
    end
  end

endmodule
