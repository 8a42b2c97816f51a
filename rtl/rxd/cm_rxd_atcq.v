// Store-and-forward queue of whole TLPs for the translation cache.
module cm_rxd_atcq #(
    parameter WIDTH = 136,
    parameter DEPTH = 16,
    parameter AW    = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             commit,     // with the last push of a TLP
    input  wire             rewind,     // drop the TLP being written
    output wire             full,
    output wire             pop_valid,
    input  wire             pop,
    output wire [WIDTH-1:0] pop_data
);

  reg  [WIDTH-1:0] mem_q                      [0:DEPTH-1];
  reg  [     AW:0] wr_ptr_q;
  reg  [     AW:0] commit_ptr_q;
  reg  [     AW:0] rd_ptr_q;

  wire [     AW:0] wr_next = wr_ptr_q + 1'b1;
  wire [     AW:0] used = wr_ptr_q - rd_ptr_q;

  assign full      = used[AW];
  assign pop_valid = (rd_ptr_q != commit_ptr_q);
  assign pop_data  = mem_q[rd_ptr_q[AW-1:0]];

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= {(AW + 1) {1'b0}};
      commit_ptr_q <= {(AW + 1) {1'b0}};
      rd_ptr_q     <= {(AW + 1) {1'b0}};
    end else begin
      if (rewind) begin
        wr_ptr_q <= commit_ptr_q;
      end else if (push) begin
        wr_ptr_q <= wr_next;
      end
      if (commit) begin
        commit_ptr_q <= wr_next;
      end
      if (pop && pop_valid) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (push && !full) begin
      mem_q[wr_ptr_q[AW-1:0]] <= push_data;
    end
  end

endmodule
