// Requester ID table, rebuilt by a running sum over the VFs after any change.
`include "cm_widths.vh"

module cm_ctl_rid (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [          `CM_RID_W-1:0] pf_rid,
    input  wire [                   15:0] first_vf_offset,
    input  wire [                   15:0] vf_stride,
    output wire [`CM_NFUNC*`CM_RID_W-1:0] ctl_rid,
    output reg                            rid_valid         // a full sweep since the last change
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NVF = CM_NVF;
  localparam IDX_W = CM_FUNC_W;

  // SIDEBAND INPUTS
  // Registered first, so the change compare and the first sum start from flops.
  reg [CM_RID_W-1:0] pf_rid_q;
  reg [15:0] first_vf_offset_q;
  reg [15:0] vf_stride_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_rid_q          <= {CM_RID_W{1'b0}};
      first_vf_offset_q <= 16'b0;
      vf_stride_q       <= 16'b0;
    end else begin
      pf_rid_q          <= pf_rid;
      first_vf_offset_q <= first_vf_offset;
      vf_stride_q       <= vf_stride;
    end
  end

  // SNAPSHOT AND SWEEP
  reg [CM_RID_W-1:0] rid_pf_q;
  reg [CM_RID_W-1:0] rid_offset_q;
  reg [CM_RID_W-1:0] rid_stride_q;
  reg [IDX_W-1:0] rid_idx_q;
  reg [CM_RID_W-1:0] rid_sum_q;

  wire rid_change = (pf_rid_q != rid_pf_q) || (first_vf_offset_q != rid_offset_q)
      || (vf_stride_q != rid_stride_q);
  wire rid_wrap = rid_idx_q == NVF[IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rid_pf_q     <= 16'b0;
      rid_offset_q <= 16'b0;
      rid_stride_q <= 16'b0;
      rid_idx_q    <= 6'd1;
      rid_sum_q    <= 16'b0;
    end else if (rid_change) begin
      rid_pf_q     <= pf_rid_q;
      rid_offset_q <= first_vf_offset_q;
      rid_stride_q <= vf_stride_q;
      rid_idx_q    <= 6'd1;
      rid_sum_q    <= pf_rid_q + first_vf_offset_q;
    end else if (rid_wrap) begin
      rid_idx_q <= 6'd1;
      rid_sum_q <= rid_pf_q + rid_offset_q;
    end else begin
      rid_idx_q <= rid_idx_q + 1'b1;
      rid_sum_q <= rid_sum_q + rid_stride_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rid_valid <= 1'b0;
    end else if (rid_change) begin
      rid_valid <= 1'b0;
    end else if (rid_wrap) begin
      rid_valid <= 1'b1;
    end
  end

  // TABLE
  reg [CM_RID_W-1:0] rid_vf_q[1:NVF];

  genvar f;
  generate
    for (f = 1; f <= NVF; f = f + 1) begin : g_vf
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rid_vf_q[f] <= 16'b0;
        end else if (!rid_change && (rid_idx_q == f)) begin
          rid_vf_q[f] <= rid_sum_q;
        end
      end

      assign ctl_rid[CM_RID_W*f+:CM_RID_W] = rid_vf_q[f];
    end
  endgenerate

  assign ctl_rid[CM_RID_W-1:0] = rid_pf_q;

endmodule
