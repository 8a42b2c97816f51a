// Port-level protocol assertions for the CTR_DRBG engine.
module cm_drbg_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_ready,
    input logic         rsp_valid,
    input logic         rsp_ready,
    input logic [127:0] rsp_data,
    input logic [  5:0] rsp_instance,
    input logic [  7:0] rsp_tag,
    input logic         rsp_last,
    input logic [  2:0] rsp_status,
    input logic         seed_req_valid,
    input logic         seed_req_ready,
    input logic [  5:0] seed_req_instance,
    input logic         seed_req_gen,
    input logic         seed_rsp_ready,
    input logic         reg_valid,
    input logic         reg_ready,
    input logic         reg_write,
    input logic         reg_rvalid,
    input logic [ 32:0] flr_req,
    input logic [ 32:0] flr_done
);

  // RESPONSE IN PROGRESS
  logic       in_rsp;
  logic [5:0] rsp_inst_q;
  logic [7:0] rsp_tag_q;
  logic       read_taken_q;
  logic [32:0] flr_req_q;
  logic       out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_rsp         <= 1'b0;
      rsp_inst_q     <= '0;
      rsp_tag_q      <= '0;
      read_taken_q   <= 1'b0;
      flr_req_q      <= '0;
      out_of_reset_q <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ready) begin
        in_rsp     <= !rsp_last;
        rsp_inst_q <= rsp_instance;
        rsp_tag_q  <= rsp_tag;
      end
      read_taken_q   <= reg_valid && reg_ready && !reg_write;
      flr_req_q      <= flr_req;
      out_of_reset_q <= 1'b1;
    end
  end

  // RESET
  a_cmd_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_ready)
  else $error("cm_drbg: cmd_ready high in reset");

  a_seed_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !seed_rsp_ready)
  else $error("cm_drbg: seed_rsp_ready high in reset");

  // HANDSHAKES
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      {rsp_data, rsp_instance, rsp_tag, rsp_last, rsp_status}
  ))
  else $error("cm_drbg: response beat changed or withdrawn before it was taken");

  a_seed_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_req_valid && !seed_req_ready |=> seed_req_valid && $stable(
      {seed_req_instance, seed_req_gen}
  ))
  else $error("cm_drbg: seed request changed or withdrawn before it was taken");

  // RESPONSES
  a_ok_until_last :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_last |-> rsp_status == 3'd0)
  else $error("cm_drbg: status %0d on a beat that is not the last", rsp_status);

  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && in_rsp |-> rsp_instance == rsp_inst_q && rsp_tag == rsp_tag_q)
  else
    $error(
        "cm_drbg: beat of instance %0d tag %0d inside the response of instance %0d tag %0d",
        rsp_instance,
        rsp_tag,
        rsp_inst_q,
        rsp_tag_q
    );

  // REGISTERS
  a_rvalid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_taken_q == reg_rvalid)
  else $error("cm_drbg: reg_rvalid %0b one cycle after a read taken %0b", reg_rvalid, read_taken_q);

  // FLR
  // flr_done answers a request and falls in the cycle after it falls
  a_flr_done_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> (flr_done & ~flr_req & ~flr_req_q) == 33'd0)
  else $error("cm_drbg: flr_done %h without its request (flr_req %h)", flr_done, flr_req);

endmodule

bind cm_drbg cm_drbg_chk u_cm_drbg_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_ready        (cmd_ready),
    .rsp_valid        (rsp_valid),
    .rsp_ready        (rsp_ready),
    .rsp_data         (rsp_data),
    .rsp_instance     (rsp_instance),
    .rsp_tag          (rsp_tag),
    .rsp_last         (rsp_last),
    .rsp_status       (rsp_status),
    .seed_req_valid   (seed_req_valid),
    .seed_req_ready   (seed_req_ready),
    .seed_req_instance(seed_req_instance),
    .seed_req_gen     (seed_req_gen),
    .seed_rsp_ready   (seed_rsp_ready),
    .reg_valid        (reg_valid),
    .reg_ready        (reg_ready),
    .reg_write        (reg_write),
    .reg_rvalid       (reg_rvalid),
    .flr_req          (flr_req),
    .flr_done         (flr_done)
);
