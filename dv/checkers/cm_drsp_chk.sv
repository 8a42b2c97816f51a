// Assertions on the response port, the FIFO credits and FLR aborts of cm_drsp.
module cm_drsp_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 32:0] flr_req,
    input logic         rsp_valid,
    input logic         rsp_ready,
    input logic [127:0] rsp_data,
    input logic [  5:0] rsp_instance,
    input logic [  7:0] rsp_tag,
    input logic         rsp_last,
    input logic [  2:0] rsp_status,
    input logic         dseq_drsp_valid,
    input logic         drsp_dseq_free,
    input logic         drsp_idle,
    input logic         out_refusal_q
);

  localparam logic [2:0] ST_OK = 3'd0;
  localparam logic [2:0] ST_ABORTED = 3'd4;
  localparam int FIFO_DEPTH = 32;

  wire take = rsp_valid && rsp_ready;
  wire [63:0] flr_ext = {31'd0, flr_req};

  // PORT TRACKING
  logic port_open;
  logic [5:0] open_instance;
  logic [7:0] open_tag;
  logic [32:0] aborted;
  int outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open <= 1'b0;
      open_instance <= '0;
      open_tag <= '0;
      aborted <= '0;
      outstanding <= 0;
    end else begin
      if (take) begin
        port_open <= !rsp_last;
        open_instance <= rsp_instance;
        open_tag <= rsp_tag;
      end
      for (int f = 0; f < 33; f++) begin
        if (!flr_req[f]) begin
          aborted[f] <= 1'b0;
        end else if (take && port_open && rsp_status == ST_ABORTED && rsp_instance == 6'(f)) begin
          aborted[f] <= 1'b1;
        end
      end
      outstanding <= outstanding + int'(dseq_drsp_valid) - int'(drsp_dseq_free);
    end
  end

  // HANDSHAKE
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_data
  ) && $stable(
      rsp_instance
  ) && $stable(
      rsp_tag
  ) && $stable(
      rsp_last
  ) && $stable(
      rsp_status
  ))
  else $error("cm_drsp: response beat dropped or changed before it was taken");

  a_status_ok_inside :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_last |-> rsp_status == ST_OK)
  else $error("cm_drsp: status %0d on a beat that is not the last", rsp_status);

  // ORDER ON THE PORT
  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && port_open |-> !out_refusal_q && rsp_instance == open_instance && rsp_tag == open_tag)
  else
    $error(
        "cm_drsp: beat of instance %0d tag %0d inside a response of instance %0d tag %0d",
        rsp_instance,
        rsp_tag,
        open_instance,
        open_tag
    );

  a_no_selftest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !out_refusal_q |-> rsp_instance != 6'd33)
  else $error("cm_drsp: self-test response on the port");

  // CREDITS
  // The free pulse trails its pop by one cycle, so with the FIFO empty
  // exactly that pulse may still be owed.
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding >= 0 && outstanding <= FIFO_DEPTH)
  else $error("cm_drsp: %0d entries held against 32 credits", outstanding);

  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      drsp_idle |-> outstanding == int'(drsp_dseq_free))
  else $error("cm_drsp: idle with %0d entries not freed", outstanding);

  // FLR
  a_abort_in_flr :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && rsp_status == ST_ABORTED && !out_refusal_q |-> port_open && flr_ext[rsp_instance])
  else
    $error(
        "cm_drsp: ABORTED beat of instance %0d outside its FLR or a started response", rsp_instance
    );

  a_quiet_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !out_refusal_q && rsp_instance < 6'd33 |-> !aborted[rsp_instance[5:0]])
  else $error("cm_drsp: beat of instance %0d after its ABORTED beat in the same FLR", rsp_instance);

endmodule

bind cm_drsp cm_drsp_chk u_cm_drsp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .flr_req        (flr_req),
    .rsp_valid      (rsp_valid),
    .rsp_ready      (rsp_ready),
    .rsp_data       (rsp_data),
    .rsp_instance   (rsp_instance),
    .rsp_tag        (rsp_tag),
    .rsp_last       (rsp_last),
    .rsp_status     (rsp_status),
    .dseq_drsp_valid(dseq_drsp_valid),
    .drsp_dseq_free (drsp_dseq_free),
    .drsp_idle      (drsp_idle),
    .out_refusal_q  (out_refusal_q)
);
