// Merge of the three posted producers into the posted port, one whole TLP at a time.
`include "cm_widths.vh"

module cm_txa_pmux #(
    parameter PRODUCERS = 3  // up to four, for the two-bit indices
) (
    input wire clk,
    input wire rst_n,

    // PRODUCERS
    input wire [PRODUCERS-1:0] in_valid,
    output wire [PRODUCERS-1:0] in_ready,
    input wire [PRODUCERS-1:0] in_sop,
    input wire [PRODUCERS-1:0] in_eop,
    input wire [PRODUCERS*`CM_BEAT_W-1:0] in_data,

    // POSTED PORT
    output wire                  out_valid,
    input  wire                  out_ready,
    output wire                  out_sop,
    output wire                  out_eop,
    output wire [`CM_BEAT_W-1:0] out_data,
    output wire [           1:0] out_src     // producer of the beat
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include file holds more fields than one module uses.
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_W = CM_BEAT_W;

  // LOCK
  // A producer keeps the port from the cycle its first beat is offered to its
  // last beat, so TLPs never interleave in the posted queue and an offered
  // beat stays on the port until it is taken. A producer that withdraws a
  // first beat not yet taken gives the lock up, and the pick runs again in
  // the next cycle.
  reg           locked_q;
  reg           started_q;  // a beat of the locked TLP was taken
  reg     [1:0] lock_index_q;
  reg     [1:0] last_index_q;

  // ROUND ROBIN PICK
  // Only between TLPs; the producer after the last one served comes first.
  reg     [1:0] pick;
  reg           pick_found;
  reg     [2:0] sum;
  reg     [1:0] candidate;
  integer       step;

  always @(*) begin
    pick       = last_index_q;
    pick_found = 1'b0;
    for (step = 1; step <= PRODUCERS; step = step + 1) begin
      sum       = {1'b0, last_index_q} + step[2:0];
      candidate = (sum >= PRODUCERS) ? sum[1:0] - PRODUCERS[1:0] : sum[1:0];
      if (!pick_found && in_valid[candidate]) begin
        pick_found = 1'b1;
        pick       = candidate;
      end
    end
  end

  wire [1:0] select = locked_q ? lock_index_q : pick;
  wire       select_valid = locked_q ? in_valid[lock_index_q] : pick_found;
  wire       accept = select_valid && out_ready;
  wire       withdrawn = locked_q && !started_q && !in_valid[lock_index_q];

  // BEATS STRAIGHT THROUGH
  assign out_valid = select_valid;
  assign out_sop   = in_sop[select];
  assign out_eop   = in_eop[select];
  assign out_data  = in_data[select*BEAT_W+:BEAT_W];
  assign out_src   = select;

  genvar p;
  generate
    for (p = 0; p < PRODUCERS; p = p + 1) begin : g_ready
      assign in_ready[p] = out_ready && select_valid && (select == p);
    end
  endgenerate

  // LOCK AND POINTER UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q     <= 1'b0;
      started_q    <= 1'b0;
      lock_index_q <= 2'd0;
      last_index_q <= PRODUCERS[1:0] - 2'd1;
    end else if (accept && out_eop) begin
      locked_q     <= 1'b0;
      started_q    <= 1'b0;
      last_index_q <= select;
    end else if (withdrawn) begin
      locked_q <= 1'b0;
    end else if (select_valid) begin
      locked_q     <= 1'b1;
      lock_index_q <= select;
      if (accept) begin
        started_q <= 1'b1;
      end
    end
  end

endmodule
