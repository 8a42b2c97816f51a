module prove_errq_kept (
    input wire         clk,
    input wire         rst_n,
    input wire         rxd_ctl_err_valid,
    input wire [  5:0] rxd_ctl_err_func,
    input wire [  2:0] rxd_ctl_err_type,
    input wire [127:0] rxd_ctl_err_hdr,
    input wire         atc_ctl_err_valid,
    input wire [  5:0] atc_ctl_err_func,
    input wire [127:0] atc_ctl_err_hdr,
    input wire         pool_ctl_ded_valid,
    input wire [  5:0] pool_ctl_ded_func,
    input wire         cnd_ctl_kat_fail,
    input wire         err_ready
);

  localparam NFUNC = 33;
  localparam NTYPES = 7;
  localparam NPEND = NFUNC * NTYPES;
  localparam DEPTH = 4;
  localparam REC_W = 139;  // {func, type, hdr_valid, overflow, hdr}

  wire         err_valid;
  wire [  5:0] err_func;
  wire [  2:0] err_type;
  wire         err_hdr_valid;
  wire         err_overflow;
  wire [127:0] err_hdr;
  wire         errq_spill;

  cm_ctl_errq dut (
      .clk(clk),
      .rst_n(rst_n),
      .rxd_ctl_err_valid(rxd_ctl_err_valid),
      .rxd_ctl_err_func(rxd_ctl_err_func),
      .rxd_ctl_err_type(rxd_ctl_err_type),
      .rxd_ctl_err_hdr(rxd_ctl_err_hdr),
      .atc_ctl_err_valid(atc_ctl_err_valid),
      .atc_ctl_err_func(atc_ctl_err_func),
      .atc_ctl_err_hdr(atc_ctl_err_hdr),
      .pool_ctl_ded_valid(pool_ctl_ded_valid),
      .pool_ctl_ded_func(pool_ctl_ded_func),
      .cnd_ctl_kat_fail(cnd_ctl_kat_fail),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err_func(err_func),
      .err_type(err_type),
      .err_hdr_valid(err_hdr_valid),
      .err_overflow(err_overflow),
      .err_hdr(err_hdr),
      .errq_spill(errq_spill)
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // RX decode raises types 0 to 3 only.
  always @(*) begin
    if (rxd_ctl_err_valid) begin
      assume (rxd_ctl_err_type <= 3'd3);
    end
  end

  // REFERENCE QUEUE
  // Written from the error-report rules: 4 records, overflow records first
  // while there is room, then new errors in port order; an error that finds
  // no room sets the pending bit of its function and type, functions above
  // 32 that of the PF.
  reg [REC_W-1:0] ref_rec_q[0:DEPTH-1];
  reg [1:0] ref_head_q;
  reg [2:0] ref_count_q;
  reg [NPEND-1:0] ref_pend_q;

  reg [4:0] offer_valid;
  reg [REC_W-1:0] offer_rec[0:4];
  reg [5:0] low_func;
  reg [2:0] low_type;
  reg low_found;
  reg [2:0] free;
  reg [2:0] placed;
  reg [REC_W-1:0] next_rec[0:DEPTH-1];
  reg [NPEND-1:0] next_pend;
  reg [5:0] row;
  reg [1:0] slot;
  integer i;
  integer j;

  always @(*) begin
    low_found = 1'b0;
    low_func  = 6'd0;
    low_type  = 3'd0;
    for (i = 0; i < NFUNC; i = i + 1) begin
      for (j = 0; j < NTYPES; j = j + 1) begin
        if (!low_found && ref_pend_q[i*NTYPES+j]) begin
          low_found = 1'b1;
          low_func  = i;
          low_type  = j;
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
    for (i = 0; i < 5; i = i + 1) begin
      if (offer_valid[i]) begin
        if (placed < free) begin
          slot = ref_head_q + ref_count_q[1:0] + placed[1:0];
          next_rec[slot] = offer_rec[i];
          placed = placed + 3'd1;
        end else begin
          row = (offer_rec[i][138:133] < NFUNC) ? offer_rec[i][138:133] : 6'd0;
          next_pend[row*NTYPES+offer_rec[i][132:130]] = 1'b1;
        end
      end
    end
  end

  wire ref_valid = ref_count_q != 3'd0;
  wire ref_pop = ref_valid && err_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_head_q  <= 2'd0;
      ref_count_q <= 3'd0;
      ref_pend_q  <= {NPEND{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        ref_rec_q[i] <= {REC_W{1'b0}};
      end
    end else begin
      ref_head_q  <= ref_head_q + ref_pop;
      ref_count_q <= ref_count_q + placed - ref_pop;
      ref_pend_q  <= next_pend;
      for (i = 0; i < DEPTH; i = i + 1) begin
        ref_rec_q[i] <= next_rec[i];
      end
    end
  end

  // PROPERTIES
  // The error port shows the reference head. The queue state is also held
  // equal to the reference slot for slot, so that the one assertion is
  // inductive on its own.
  wire [REC_W-1:0] ref_head_rec = ref_rec_q[ref_head_q];
  wire [REC_W-1:0] head_rec = {err_func, err_type, err_hdr_valid, err_overflow, err_hdr};
  wire port_match = err_valid == ref_valid && (!ref_valid || head_rec == ref_head_rec);
  wire state_match = ref_count_q <= DEPTH && dut.errq_head_q == ref_head_q &&
      dut.errq_count_q == ref_count_q && dut.errq_pend_q == ref_pend_q &&
      dut.errq_rec_q[0] == ref_rec_q[0] && dut.errq_rec_q[1] == ref_rec_q[1] &&
      dut.errq_rec_q[2] == ref_rec_q[2] && dut.errq_rec_q[3] == ref_rec_q[3];

  always @(posedge clk) begin
    if (rst_n) begin
      errq_kept : assert (port_match && state_match);
    end
  end

endmodule
