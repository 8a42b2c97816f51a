// FLR sequencing per function, with a PF FLR or a VF Enable fall resetting every VF.
`include "cm_widths.vh"

module cm_ctl_flr (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [ `CM_NFUNC-1:0] flr_req,
    output wire [ `CM_NFUNC-1:0] flr_done,
    input  wire                  vf_enable,
    input  wire [`CM_FUNC_W-1:0] num_vfs,
    input  wire [ `CM_NFUNC-1:0] hrt_flr_done,
    input  wire [ `CM_NFUNC-1:0] pool_flr_done,
    input  wire [ `CM_NFUNC-1:0] dma_flr_done,
    input  wire [ `CM_NFUNC-1:0] msix_flr_done,
    input  wire [ `CM_NFUNC-1:0] txa_ctl_pending,
    output wire [ `CM_NFUNC-1:0] ctl_flr_busy,
    output reg  [ `CM_NFUNC-1:0] ctl_func_ok,
    output wire                  flr_vf_busy
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NFUNC = CM_NFUNC;
  localparam ST_IDLE = 2'd0;
  localparam ST_BUSY = 2'd1;
  localparam ST_DONE = 2'd2;

  // Units see ctl_flr_busy a cycle late and RX decode may still hold a request
  // checked just before it, so no sequence ends in fewer than 8 cycles.
  localparam WAIT_W = 3;

  reg  [       1:0] flr_state_q                                          [0:NFUNC-1];
  reg  [WAIT_W-1:0] flr_wait_q                                           [0:NFUNC-1];
  reg  [ NFUNC-1:0] flr_pool_q;  // zeroize seen finished
  reg               flr_vf_enable_q;
  wire [ NFUNC-1:0] flr_busy;
  wire [ NFUNC-1:0] flr_start;

  // VF SWEEP
  wire              pf_start = (flr_state_q[0] == ST_IDLE) && flr_req[0];
  wire              vf_fall = flr_vf_enable_q && !vf_enable;
  wire              sweep = pf_start || vf_fall;

  assign flr_vf_busy = |flr_busy[NFUNC-1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_vf_enable_q <= 1'b0;
    end else begin
      flr_vf_enable_q <= vf_enable;
    end
  end

  // PER-FUNCTION SEQUENCE
  genvar f;
  generate
    for (f = 0; f < NFUNC; f = f + 1) begin : g_func
      localparam [CM_FUNC_W-1:0] FUNC = f;
      wire waited = &flr_wait_q[f];
      wire units_done = waited && hrt_flr_done[f] && dma_flr_done[f] && msix_flr_done[f] &&
          flr_pool_q[f] &&
          !txa_ctl_pending[f];
      wire others_done = (f != 0) || !flr_vf_busy;
      wire exists = (f == 0) || (vf_enable && (num_vfs >= FUNC));

      assign flr_start[f] = (flr_state_q[f] == ST_IDLE) && (flr_req[f] || ((f != 0) && sweep));
      assign flr_busy[f]  = flr_state_q[f] == ST_BUSY;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flr_state_q[f] <= ST_IDLE;
          flr_wait_q[f]  <= {WAIT_W{1'b0}};
          flr_pool_q[f]  <= 1'b0;
          ctl_func_ok[f] <= 1'b0;
        end else begin
          case (flr_state_q[f])
            ST_IDLE: begin
              if (flr_start[f]) begin
                flr_state_q[f] <= ST_BUSY;
              end
              flr_wait_q[f] <= {WAIT_W{1'b0}};
              flr_pool_q[f] <= 1'b0;
            end
            ST_BUSY: begin
              if (!waited) begin
                flr_wait_q[f] <= flr_wait_q[f] + 1'b1;
              end
              if (waited && pool_flr_done[f]) begin
                flr_pool_q[f] <= 1'b1;
              end
              if (units_done && others_done) begin
                flr_state_q[f] <= flr_req[f] ? ST_DONE : ST_IDLE;
              end
            end
            ST_DONE: begin
              if (!flr_req[f]) begin
                flr_state_q[f] <= ST_IDLE;
              end
            end
            default: flr_state_q[f] <= ST_IDLE;
          endcase
          ctl_func_ok[f] <= exists && (flr_state_q[f] == ST_IDLE) && !flr_start[f];
        end
      end

      assign flr_done[f] = flr_state_q[f] == ST_DONE;
    end
  endgenerate

  assign ctl_flr_busy = flr_busy;

endmodule
