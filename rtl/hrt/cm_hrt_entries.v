// Held-read entries with per-function arrival order, deadlines and the completion pick.
`include "cm_widths.vh"

module cm_hrt_entries #(
    parameter META_W = `CM_RR_W
) (
    input wire clk,
    input wire rst_n,

    input wire [`CM_TIME_W-1:0] rxd_time,
    input wire [`CM_NFUNC-1:0] flr_q,  // function in FLR, registered
    input wire [`CM_NFUNC-1:0] wake_ok,  // pool holds unclaimed words, function not in FLR
    input wire [`CM_NFUNC-1:0] empty_q,  // pool empty, registered

    // allocation
    input  wire                  alloc_valid,
    input  wire [`CM_FUNC_W-1:0] alloc_func,
    input  wire [`CM_TIME_W-1:0] alloc_arrival,
    input  wire [    META_W-1:0] alloc_meta,
    output wire                  free_any,

    // pick
    input  wire                  pick_ready,
    output wire                  pick_valid,
    output wire [`CM_FUNC_W-1:0] pick_func,
    output wire [    META_W-1:0] pick_meta,
    output wire                  pick_expired,
    output wire                  pick_reset,
    output wire                  pick_want,     // pool not empty and function not in FLR

    // expired-read lane pick
    input  wire                  lane_ready,
    output wire                  lane_valid,
    output wire [`CM_FUNC_W-1:0] lane_func,
    output wire [    META_W-1:0] lane_meta,
    output wire                  lane_reset
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = CM_HRT_ENTRIES;
  localparam [CM_TIME_W-1:0] DEADLINE = CM_HRT_DEADLINE;

  // ENTRY STATE
  reg [N-1:0] valid_q;
  reg [N-1:0] expired_q;
  reg [N-1:0] flr_cand_q;
  reg [N-1:0] lane_ok_q;  // pool empty or function in FLR, a cycle late
  reg [CM_FUNC_W-1:0] func_q[0:N-1];
  reg [CM_TIME_W-1:0] arrival_q[0:N-1];
  reg [META_W-1:0] meta_q[0:N-1];
  reg [N-1:0] ahead_q[0:N-1];  // bit j: entry j is an older entry of the same function

  // FREE ENTRY
  wire [N-1:0] free_vec = ~valid_q;
  wire [N-1:0] alloc_onehot = free_vec & ~(free_vec - 1'b1);

  assign free_any = |free_vec;

  // CANDIDATES
  reg [N-1:0] head;
  reg [N-1:0] wake_cand;
  reg [N-1:0] same_func;
  reg [N-1:0] in_flr;
  reg [N-1:0] has_words;
  integer i;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      head[i]      = ~|ahead_q[i];
      wake_cand[i] = valid_q[i] & head[i] & wake_ok[func_q[i]];
      same_func[i] = valid_q[i] & (func_q[i] == alloc_func);
      in_flr[i]    = flr_q[func_q[i]];
      has_words[i] = ~flr_q[func_q[i]] & ~empty_q[func_q[i]];
    end
  end

  // Expired entries that will take no words leave by their own lane and are
  // never offered to the main pick, so the two picks cannot meet.
  wire [N-1:0] lane_cand = valid_q & expired_q & lane_ok_q;
  wire [N-1:0] exp_cand = valid_q & expired_q & ~lane_ok_q;
  wire [N-1:0] flr_cand = valid_q & flr_cand_q & ~lane_cand;

  // PICK
  // Expired entries first, then entries of functions in FLR, then woken entries.
  wire [N-1:0] class_vec = (|exp_cand) ? exp_cand : (|flr_cand) ? flr_cand : wake_cand & ~lane_cand;
  wire [N-1:0] pick_vec = class_vec & ~(class_vec - 1'b1);
  wire pick_fire = pick_ready & (|class_vec);

  reg [CM_FUNC_W-1:0] pick_func_mux;
  reg [META_W-1:0] pick_meta_mux;

  always @(*) begin
    pick_func_mux = {CM_FUNC_W{1'b0}};
    pick_meta_mux = {META_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      pick_func_mux = pick_func_mux | ({CM_FUNC_W{pick_vec[i]}} & func_q[i]);
      pick_meta_mux = pick_meta_mux | ({META_W{pick_vec[i]}} & meta_q[i]);
    end
  end

  assign pick_valid   = |class_vec;
  assign pick_func    = pick_func_mux;
  assign pick_meta    = pick_meta_mux;
  assign pick_expired = |(pick_vec & expired_q);
  // The FLR and pool bits are looked up per entry, beside the pick and not
  // behind its function mux.
  assign pick_reset   = |(pick_vec & in_flr);
  assign pick_want    = |(pick_vec & has_words);

  // LANE PICK
  wire [        N-1:0] lane_vec = lane_cand & ~(lane_cand - 1'b1);
  wire                 lane_fire = lane_ready & (|lane_cand);

  reg  [CM_FUNC_W-1:0] lane_func_mux;
  reg  [   META_W-1:0] lane_meta_mux;

  always @(*) begin
    lane_func_mux = {CM_FUNC_W{1'b0}};
    lane_meta_mux = {META_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      lane_func_mux = lane_func_mux | ({CM_FUNC_W{lane_vec[i]}} & func_q[i]);
      lane_meta_mux = lane_meta_mux | ({META_W{lane_vec[i]}} & meta_q[i]);
    end
  end

  assign lane_valid = |lane_cand;
  assign lane_func  = lane_func_mux;
  assign lane_meta  = lane_meta_mux;
  assign lane_reset = flr_q[lane_func_mux];

  wire [N-1:0] freed = (pick_fire ? pick_vec : {N{1'b0}}) | (lane_fire ? lane_vec : {N{1'b0}});
  wire [N-1:0] taken = alloc_valid ? alloc_onehot : {N{1'b0}};

  // DEADLINE
  reg [N-1:0] late;
  reg [CM_TIME_W-1:0] age;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      age     = rxd_time - arrival_q[i];
      late[i] = (age >= DEADLINE);
    end
  end

  // CONTROL FLOPS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= {N{1'b0}};
      expired_q  <= {N{1'b0}};
      flr_cand_q <= {N{1'b0}};
      lane_ok_q  <= {N{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        ahead_q[i] <= {N{1'b0}};
      end
    end else begin
      valid_q   <= (valid_q & ~freed) | taken;
      expired_q <= (expired_q | late) & valid_q & ~freed & ~taken;
      for (i = 0; i < N; i = i + 1) begin
        flr_cand_q[i] <= valid_q[i] & flr_q[func_q[i]];
        lane_ok_q[i]  <= valid_q[i] & (empty_q[func_q[i]] | flr_q[func_q[i]]);
        if (taken[i]) begin
          ahead_q[i] <= same_func & ~freed;
        end else begin
          ahead_q[i] <= ahead_q[i] & ~freed;
        end
      end
    end
  end

  // ENTRY FIELDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) begin
        func_q[i] <= {CM_FUNC_W{1'b0}};
      end
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if (taken[i]) begin
          func_q[i] <= alloc_func;
        end
      end
    end
  end

  // Payload fields carry no reset; valid_q guards every read of them.
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (taken[i]) begin
        arrival_q[i] <= alloc_arrival;
        meta_q[i]    <= alloc_meta;
      end
    end
  end

endmodule
