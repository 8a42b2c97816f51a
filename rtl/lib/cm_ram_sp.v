// Single-port RAM wrapper with one-cycle read latency.
module cm_ram_sp #(
    parameter DEPTH = 2048,
    parameter WIDTH = 39,
    parameter AW    = 11
) (
    input  wire             clk,
    input  wire             ce,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  generate
    if (DEPTH == 2048 && WIDTH == 39) begin : g_macro
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 256) begin : g_macro_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 256 && WIDTH == 128) begin : g_macro_256x128
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      // Storage has no reset, like the macro
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem_q[addr] <= wdata;
          end else begin
            rdata_q <= mem_q[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
