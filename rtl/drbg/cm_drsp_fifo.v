// Response FIFO whose entries are marked for discard by an FLR of their instance.
`include "cm_drbg_widths.vh"

module cm_drsp_fifo (
    input wire clk,
    input wire rst_n,

    input wire [`CM_DRBG_NFUNC-1:0] flr_req,

    // PUSH
    input wire                         push,
    input wire [ `CM_DRBG_BLOCK_W-1:0] push_data,
    input wire [  `CM_DRBG_INST_W-1:0] push_instance,
    input wire [   `CM_DRBG_TAG_W-1:0] push_tag,
    input wire                         push_last,
    input wire [`CM_DRBG_STATUS_W-1:0] push_status,
    input wire                         push_block,

    // HEAD
    input  wire                         pop,
    output wire                         empty,
    output wire [ `CM_DRBG_BLOCK_W-1:0] head_data,
    output wire [  `CM_DRBG_INST_W-1:0] head_instance,
    output wire [   `CM_DRBG_TAG_W-1:0] head_tag,
    output wire                         head_last,
    output wire [`CM_DRBG_STATUS_W-1:0] head_status,
    output wire                         head_block,     // status OK with an output block
    output wire                         head_discard
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = CM_DRBG_FIFO_DEPTH;
  localparam AW = 5;
  localparam FIELDS_W = CM_DRBG_TAG_W + 1 + CM_DRBG_STATUS_W + 1;
  localparam FLR_PAD = (1 << CM_DRBG_INST_W) - CM_DRBG_NFUNC;

  // Data and fields are kept apart so each array stays within the 4,096 bits
  // that synthesis builds from flops.
  reg [CM_DRBG_BLOCK_W-1:0] data_q[0:DEPTH-1];
  reg [FIELDS_W-1:0] fields_q[0:DEPTH-1];
  reg [CM_DRBG_INST_W-1:0] inst_q[0:DEPTH-1];
  reg [DEPTH-1:0] discard_q;
  reg [AW-1:0] wr_ptr_q;
  reg [AW-1:0] rd_ptr_q;
  reg [AW:0] count_q;

  // Instances 33 and above never see an FLR.
  wire [(1<<CM_DRBG_INST_W)-1:0] flr_ext = {{FLR_PAD{1'b0}}, flr_req};

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {AW{1'b0}};
      rd_ptr_q <= {AW{1'b0}};
      count_q  <= {(AW + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE

  always @(posedge clk) begin
    if (push) begin
      data_q[wr_ptr_q]   <= push_data;
      fields_q[wr_ptr_q] <= {push_tag, push_last, push_status, push_block};
      inst_q[wr_ptr_q]   <= push_instance;
    end
  end

  // DISCARD MARKS
  // Every entry looks up the FLR bit of its own instance, so all entries of
  // an instance are marked one cycle after its FLR request rises. Free
  // entries may be marked too, which is harmless because a push rewrites the
  // mark.
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_mark
      localparam [AW-1:0] SLOT = e;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          discard_q[e] <= 1'b0;
        end else if (push && wr_ptr_q == SLOT) begin
          discard_q[e] <= flr_ext[push_instance];
        end else if (flr_ext[inst_q[e]]) begin
          discard_q[e] <= 1'b1;
        end
      end
    end
  endgenerate

  // HEAD
  assign empty = (count_q == {(AW + 1) {1'b0}});
  assign head_data = data_q[rd_ptr_q];
  assign {head_tag, head_last, head_status, head_block} = fields_q[rd_ptr_q];
  assign head_instance = inst_q[rd_ptr_q];
  assign head_discard = discard_q[rd_ptr_q] || flr_ext[head_instance];

endmodule
