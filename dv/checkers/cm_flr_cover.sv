// Cover points for FLRs that start while a ring entry is inside the DMA ring engine.
module cm_flr_cover (
    input logic clk,
    input logic rst_n,

    input logic [32:0] bus_master_en,
    input logic [32:0] ctl_flr_busy,
    input logic [32:0] dma_flr_done,

    input logic       dma_pool_req_valid,
    input logic       pool_dma_req_ready,
    input logic [5:0] dma_pool_req_func,
    input logic       pool_dma_gnt_valid,
    input logic       pool_dma_gnt_ok,

    input logic       dma_atc_lk_valid,
    input logic       atc_dma_lk_ready,
    input logic [1:0] dma_atc_lk_kind,
    input logic [5:0] dma_atc_lk_func,
    input logic       atc_dma_an_valid,
    input logic       atc_dma_an_hit,

    input logic         dma_txa_valid,
    input logic         txa_dma_ready,
    input logic         dma_txa_sop,
    input logic         dma_txa_eop,
    input logic [127:0] dma_txa_data
);

  localparam int NF = 33;

  // POOL REQUESTS IN FLIGHT
  // Grants come back one per request, in request order
  logic [5:0] req_func_q[4];
  logic [1:0] req_head_q;
  logic [1:0] req_tail_q;

  wire req_push = dma_pool_req_valid && pool_dma_req_ready;

  // FINAL LOOKUPS
  // Each is answered two cycles after it is taken
  logic [1:0] final_valid_q;
  logic [5:0] final_func_q[2];

  wire lk_final = dma_atc_lk_valid && atc_dma_lk_ready && dma_atc_lk_kind == 2'd1;
  wire final_hit = atc_dma_an_valid && atc_dma_an_hit && final_valid_q[1];

  // TX PORT
  logic [5:0] tlp_func_q;
  logic tlp_entry_q;

  wire [5:0] beat_func = dma_txa_sop ? dma_txa_data[5:0] : tlp_func_q;
  wire beat_entry = dma_txa_sop ? dma_txa_data[24:15] == 10'd16 : tlp_entry_q;
  wire entry_taken = dma_txa_valid && txa_dma_ready && dma_txa_eop && beat_entry;

  // PER-FUNCTION COUNTS
  // Cleared when bus mastering is off or the FLR ends, which drop the ring's work
  int granted_q[NF];
  int numbered_q[NF];
  int taken_q[NF];
  logic [NF-1:0] busy_q;
  logic [NF-1:0] busy_q2;
  logic [NF-1:0] busy_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_head_q <= '0;
      req_tail_q <= '0;
      final_valid_q <= '0;
      tlp_func_q <= '0;
      tlp_entry_q <= 1'b0;
      busy_q <= '0;
      busy_q2 <= '0;
      busy_q3 <= '0;
      for (int f = 0; f < NF; f++) begin
        granted_q[f]  <= 0;
        numbered_q[f] <= 0;
        taken_q[f]    <= 0;
      end
    end else begin
      if (req_push) begin
        req_func_q[req_tail_q] <= dma_pool_req_func;
        req_tail_q <= req_tail_q + 2'd1;
      end
      if (pool_dma_gnt_valid) begin
        req_head_q <= req_head_q + 2'd1;
        if (pool_dma_gnt_ok)
          granted_q[req_func_q[req_head_q]] <= granted_q[req_func_q[req_head_q]] + 1;
      end

      final_valid_q   <= {final_valid_q[0], lk_final};
      final_func_q[0] <= dma_atc_lk_func;
      final_func_q[1] <= final_func_q[0];
      if (final_hit) numbered_q[final_func_q[1]] <= numbered_q[final_func_q[1]] + 1;

      if (dma_txa_valid && txa_dma_ready) begin
        tlp_func_q  <= beat_func;
        tlp_entry_q <= beat_entry;
      end
      if (entry_taken) taken_q[beat_func] <= taken_q[beat_func] + 1;

      busy_q  <= ctl_flr_busy;
      busy_q2 <= busy_q;
      busy_q3 <= busy_q2;
      for (int f = 1; f < NF; f++) begin
        if (!bus_master_en[f] || busy_q[f] && !ctl_flr_busy[f]) begin
          granted_q[f]  <= 0;
          numbered_q[f] <= 0;
          taken_q[f]    <= 0;
        end
      end
    end
  end

  // FLR STARTS
  // An entry with a final hit is numbered, one granted and not yet numbered
  // or taken is staged. Without ATS nothing is numbered.
  logic flr_start;
  logic flr_staged;
  logic flr_numbered;
  logic flr_on_port;
  logic flr_ring_work;  // ring work left in the third cycle of an FLR

  always_comb begin
    flr_start = 1'b0;
    flr_staged = 1'b0;
    flr_numbered = 1'b0;
    flr_on_port = 1'b0;
    flr_ring_work = 1'b0;
    for (int f = 1; f < NF; f++) begin
      if (ctl_flr_busy[f] && !busy_q[f]) begin
        flr_start = 1'b1;
        if (numbered_q[f] > taken_q[f]) begin
          flr_numbered = 1'b1;
          if (granted_q[f] > numbered_q[f]) flr_staged = 1'b1;
        end else if (granted_q[f] > taken_q[f]) flr_staged = 1'b1;
        if (dma_txa_valid && beat_entry && beat_func == 6'(f)) flr_on_port = 1'b1;
      end
      if (ctl_flr_busy[f] && busy_q2[f] && !busy_q3[f] && !dma_flr_done[f]) flr_ring_work = 1'b1;
    end
  end

  c_flr_staged :
  cover property (@(posedge clk) disable iff (!rst_n) flr_staged);

  c_flr_numbered :
  cover property (@(posedge clk) disable iff (!rst_n) flr_numbered);

  c_flr_on_port :
  cover property (@(posedge clk) disable iff (!rst_n) flr_on_port);

  c_flr_ring_work :
  cover property (@(posedge clk) disable iff (!rst_n) flr_ring_work);

  // HIT COUNTS
  int starts;
  int staged;
  int numbered;
  int on_port;
  int ring_work;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts <= 0;
      staged <= 0;
      numbered <= 0;
      on_port <= 0;
      ring_work <= 0;
    end else begin
      starts <= starts + int'(flr_start);
      staged <= staged + int'(flr_staged);
      numbered <= numbered + int'(flr_numbered);
      on_port <= on_port + int'(flr_on_port);
      ring_work <= ring_work + int'(flr_ring_work);
    end
  end

  final
    $display(
        "cm_flr_cover: %0d VF FLR starts, %0d with an entry staged, %0d with an entry numbered, %0d with an entry on the TX port, %0d with ring work left in the third cycle",
        starts,
        staged,
        numbered,
        on_port,
        ring_work
    );

endmodule

bind cm_dma cm_flr_cover u_cm_flr_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .bus_master_en     (bus_master_en),
    .ctl_flr_busy      (ctl_flr_busy),
    .dma_flr_done      (dma_flr_done),
    .dma_pool_req_valid(dma_pool_req_valid),
    .pool_dma_req_ready(pool_dma_req_ready),
    .dma_pool_req_func (dma_pool_req_func),
    .pool_dma_gnt_valid(pool_dma_gnt_valid),
    .pool_dma_gnt_ok   (pool_dma_gnt_ok),
    .dma_atc_lk_valid  (dma_atc_lk_valid),
    .atc_dma_lk_ready  (atc_dma_lk_ready),
    .dma_atc_lk_kind   (dma_atc_lk_kind),
    .dma_atc_lk_func   (dma_atc_lk_func),
    .atc_dma_an_valid  (atc_dma_an_valid),
    .atc_dma_an_hit    (atc_dma_an_hit),
    .dma_txa_valid     (dma_txa_valid),
    .txa_dma_ready     (txa_dma_ready),
    .dma_txa_sop       (dma_txa_sop),
    .dma_txa_eop       (dma_txa_eop),
    .dma_txa_data      (dma_txa_data)
);
