// Assertions for function control.
module cm_ctl_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [32:0] flr_req,
    input logic [32:0] flr_done,
    input logic [32:0] ctl_flr_busy,
    input logic [32:0] ctl_func_ok,
    input logic        err_valid,
    input logic        err_ready,
    input logic [ 5:0] err_func,
    input logic [ 2:0] err_type,
    input logic        err_hdr_valid,
    input logic        err_overflow
);

  a_done_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) ((flr_done & ~$past(
      flr_done
  )) & ~flr_req) == 0)
  else $error("flr_done rose without flr_req");

  a_done_drops :
  assert property (@(posedge clk) disable iff (!rst_n) ((flr_done & $past(
      flr_done
  ) & ~$past(
      flr_req
  ))) == 0)
  else $error("flr_done held after flr_req fell");

  a_busy_not_ok :
  assert property (@(posedge clk) disable iff (!rst_n) (ctl_flr_busy & ctl_func_ok) == 0)
  else $error("function in FLR marked ok");

  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !err_ready |=> err_valid
      && $stable(
      {err_func, err_type, err_hdr_valid, err_overflow}
  ))
  else $error("error record changed while stalled");

  a_err_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid |-> !(err_hdr_valid && err_overflow))
  else $error("error record with both header and overflow flags");

endmodule

bind cm_ctl cm_ctl_chk u_cm_ctl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flr_req      (flr_req),
    .flr_done     (flr_done),
    .ctl_flr_busy (ctl_flr_busy),
    .ctl_func_ok  (ctl_func_ok),
    .err_valid    (err_valid),
    .err_ready    (err_ready),
    .err_func     (err_func),
    .err_type     (err_type),
    .err_hdr_valid(err_hdr_valid),
    .err_overflow (err_overflow)
);
