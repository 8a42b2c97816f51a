  // REFERENCE QUEUE
  wire           ref_valid;
  wire [  138:0] ref_head_rec;  // {func, type, hdr_valid, overflow, hdr}
  wire [    1:0] ref_head_q;
  wire [    2:0] ref_count_q;
  wire [  230:0] ref_pend_q;  // bit func*7+type
  wire [4*139-1:0] ref_rec_flat;

  cm_ref_errq u_ref (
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
      .err_ready(err_ready),
      .ref_valid(ref_valid),
      .ref_head_rec(ref_head_rec),
      .ref_head_q(ref_head_q),
      .ref_count_q(ref_count_q),
      .ref_pend_q(ref_pend_q),
      .ref_rec_flat(ref_rec_flat)
  );
