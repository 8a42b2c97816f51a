`ifndef CM_FORMAL_REF_SVH
`define CM_FORMAL_REF_SVH

// ROUND-ROBIN PASS COUNTS
// Ordinary grants to other ports while a port stays ready, counted only
// while no expired completion is ready.
module cm_ref_arb_passed #(
    parameter PORTS = 5,
    parameter EXP   = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [  PORTS-1:0] ready_q,
    input  wire               any_urgent,
    input  wire               grant,
    input  wire [        2:0] grant_port,
    output wire [PORTS*4-1:0] passed
);

  genvar g;
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      reg [3:0] passed_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          passed_q <= 4'd0;
        end else if (g == EXP || !ready_q[g] || (grant && grant_port == g)) begin
          passed_q <= 4'd0;
        end else if (grant && !any_urgent && passed_q != 4'hf) begin
          passed_q <= passed_q + 4'd1;
        end
      end

      assign passed[g*4+:4] = passed_q;
    end
  endgenerate

endmodule

// ERROR QUEUE
// Four records, overflow records first while there is room, then new errors
// in port order. An error that finds no room sets the pending bit of its
// function and type, functions above 32 that of the PF.
module cm_ref_errq (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           rxd_ctl_err_valid,
    input  wire [    5:0] rxd_ctl_err_func,
    input  wire [    2:0] rxd_ctl_err_type,
    input  wire [  127:0] rxd_ctl_err_hdr,
    input  wire           atc_ctl_err_valid,
    input  wire [    5:0] atc_ctl_err_func,
    input  wire [  127:0] atc_ctl_err_hdr,
    input  wire           pool_ctl_ded_valid,
    input  wire [    5:0] pool_ctl_ded_func,
    input  wire           cnd_ctl_kat_fail,
    input  wire           err_ready,
    output wire           ref_valid,
    output wire [  138:0] ref_head_rec,   // {func, type, hdr_valid, overflow, hdr}
    output reg  [    1:0] ref_head_q,
    output reg  [    2:0] ref_count_q,
    output reg  [  230:0] ref_pend_q,     // bit func*7+type
    output wire [4*139-1:0] ref_rec_flat
);

  localparam NFUNC = 33;
  localparam NTYPES = 7;
  localparam NPEND = NFUNC * NTYPES;
  localparam DEPTH = 4;
  localparam REC_W = 139;

  reg     [REC_W-1:0] ref_rec_q  [0:DEPTH-1];
  reg     [      4:0] offer_valid;
  reg     [REC_W-1:0] offer_rec  [      0:4];
  reg     [      5:0] low_func;
  reg     [      2:0] low_type;
  reg                 low_found;
  reg     [      2:0] free;
  reg     [      2:0] placed;
  reg     [REC_W-1:0] next_rec   [0:DEPTH-1];
  reg     [NPEND-1:0] next_pend;
  reg     [      5:0] row;
  reg     [      1:0] slot;
  integer             i;
  integer             j;

  always @(*) begin
    low_found = 1'b0;
    low_func  = 6'd0;
    low_type  = 3'd0;
    for (i = 0; i < NFUNC; i = i + 1) begin
      for (j = 0; j < NTYPES; j = j + 1) begin
        if (!low_found && ref_pend_q[i*NTYPES+j]) begin
          low_found = 1'b1;
          low_func  = i[5:0];
          low_type  = j[2:0];
        end
      end
    end

    free = DEPTH - ref_count_q;
    offer_valid[0] = low_found && free != 3'd0;
    offer_rec[0] = {low_func, low_type, 1'b0, 1'b1, 128'd0};
    offer_valid[1] = rxd_ctl_err_valid;
    offer_rec[1] = {rxd_ctl_err_func, rxd_ctl_err_type, 1'b1, 1'b0, rxd_ctl_err_hdr};
    offer_valid[2] = atc_ctl_err_valid;
    offer_rec[2] = {atc_ctl_err_func, 3'd4, 1'b1, 1'b0, atc_ctl_err_hdr};
    offer_valid[3] = pool_ctl_ded_valid;
    offer_rec[3] = {pool_ctl_ded_func, 3'd5, 1'b0, 1'b0, 128'd0};
    offer_valid[4] = cnd_ctl_kat_fail;
    offer_rec[4] = {6'd0, 3'd6, 1'b0, 1'b0, 128'd0};

    for (i = 0; i < DEPTH; i = i + 1) begin
      next_rec[i] = ref_rec_q[i];
    end
    next_pend = ref_pend_q;
    if (offer_valid[0]) begin
      next_pend[low_func*NTYPES+low_type] = 1'b0;
    end
    placed = 3'd0;
    row    = 6'd0;
    slot   = 2'd0;
    for (i = 0; i < 5; i = i + 1) begin
      if (offer_valid[i]) begin
        if (placed < free) begin
          slot           = ref_head_q + ref_count_q[1:0] + placed[1:0];
          next_rec[slot] = offer_rec[i];
          placed         = placed + 3'd1;
        end else begin
          row = (offer_rec[i][138:133] < NFUNC) ? offer_rec[i][138:133] : 6'd0;
          next_pend[row*NTYPES+offer_rec[i][132:130]] = 1'b1;
        end
      end
    end
  end

  wire pop = ref_valid && err_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_head_q  <= 2'd0;
      ref_count_q <= 3'd0;
      ref_pend_q  <= {NPEND{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        ref_rec_q[i] <= {REC_W{1'b0}};
      end
    end else begin
      ref_head_q  <= ref_head_q + {1'b0, pop};
      ref_count_q <= ref_count_q + placed - {2'b00, pop};
      ref_pend_q  <= next_pend;
      for (i = 0; i < DEPTH; i = i + 1) begin
        ref_rec_q[i] <= next_rec[i];
      end
    end
  end

  assign ref_valid    = ref_count_q != 3'd0;
  assign ref_head_rec = ref_rec_q[ref_head_q];

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_rec
      assign ref_rec_flat[g*REC_W+:REC_W] = ref_rec_q[g];
    end
  endgenerate

endmodule

`endif
