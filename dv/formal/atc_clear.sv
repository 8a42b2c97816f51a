module prove_atc_clear (
    input wire         clk,
    input wire         rst_n,
    input wire         rb_valid,
    input wire         rb_write,
    input wire [ 31:0] rb_wdata,
    input wire [  3:0] rb_be,
    input wire [  5:0] rb_func,
    input wire [ 15:0] rb_addr,
    input wire [ 32:0] ats_en,
    input wire [ 32:0] bus_master_en,
    input wire [ 32:0] ctl_flr_busy,
    input wire         rxd_atc_valid,
    input wire         rxd_atc_sop,
    input wire         rxd_atc_eop,
    input wire [127:0] rxd_atc_data,
    input wire [  5:0] rxd_atc_func,
    input wire         dma_atc_lk_valid,
    input wire [  1:0] dma_atc_lk_kind,
    input wire [  5:0] dma_atc_lk_func,
    input wire [ 51:0] dma_atc_lk_page,
    input wire [ 32:0] dma_atc_ring_on,
    input wire [  7:0] dma_atc_oldest,
    input wire         txa_atc_req_ready,
    input wire         txa_atc_inv_ready,
    input wire [  5:0] key_func,          // function and page followed
    input wire [ 51:0] key_page,
    input wire         pick               // follow the request sent in this cycle
);

  localparam SLOTS = 8;
  localparam ENTRIES = 64;
  localparam [1:0] ST_SEND = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;

  `include "atc_cache.svh"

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

  // KEY HELD FOR THE WHOLE RUN
  reg [ 5:0] key_func_q;
  reg [51:0] key_page_q;

  always @(posedge clk) begin
    key_func_q <= key_func;
    key_page_q <= key_page;
  end

  always @(*) begin
    assume (key_func < 6'd33);
    if (started) begin
      assume (key_func == key_func_q && key_page == key_page_q);
    end
    if (rxd_atc_valid) begin
      assume (rxd_atc_func < 6'd33);
    end
  end

  // RX FRAMING
  // RX decode hands over whole TLPs, each starting with its header beat.
  wire rx_beat = rxd_atc_valid && atc_rxd_ready;
  reg  rx_inside_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_inside_q <= 1'b0;
    end else if (rx_beat) begin
      rx_inside_q <= !rxd_atc_eop;
    end
  end

  always @(*) begin
    if (rxd_atc_valid) begin
      assume (rxd_atc_sop == !rx_inside_q);
    end
  end

  // CLEARS AND REQUESTS OF THE KEY PAGE
  // A request sent after the clear reaches the host after the invalidation,
  // so only its answer may be installed.
  wire key_clear = dut.inv_valid && dut.inv_func == key_func &&
      ((dut.inv_page ^ key_page) & ~dut.inv_mask) == 52'd0;
  wire req_take = atc_txa_req_valid && txa_atc_req_ready;
  wire [9:0] req_tag = atc_txa_req_data[15:6];
  wire key_req = req_take && atc_txa_req_data[5:0] == key_func &&
      atc_txa_req_data[127:76] == key_page;
  reg blocked_q;
  wire blocked = blocked_q || key_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= 1'b0;
    end else if (key_clear) begin
      blocked_q <= 1'b1;
    end else if (key_req) begin
      blocked_q <= 1'b0;
    end
  end

  // LOOKUPS OF THE KEY PAGE
  wire lk_take = dma_atc_lk_valid && atc_dma_lk_ready;
  wire key_look = lk_take && dma_atc_lk_func == key_func && dma_atc_lk_page == key_page;
  reg look_s1_q;
  reg look_s2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_s1_q <= 1'b0;
      look_s2_q <= 1'b0;
    end else begin
      look_s1_q <= key_look && blocked;
      look_s2_q <= look_s1_q;
    end
  end

  // FOLLOWED REQUEST
  // It turns stale with a clear in or after the cycle it is sent. Its
  // completion may reach the entries in its own cycle or the next, and no
  // other completion with data can install in those two cycles.
  reg track_q;
  reg [9:0] track_tag_q;
  reg dead_q;
  reg stale_cpl_q;

  wire dead = dead_q || key_clear;
  wire track_cpl = track_q && dut.cpl_valid && dut.cpl_func == key_func &&
      dut.cpl_tag == track_tag_q;
  wire stale_cpl = track_cpl && dead;
  wire key_install = dut.inst_keep && dut.inst_func == key_func && dut.inst_page == key_page;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q     <= 1'b0;
      track_tag_q <= 10'd0;
      dead_q      <= 1'b0;
      stale_cpl_q <= 1'b0;
    end else begin
      stale_cpl_q <= stale_cpl;
      if (key_req && pick && !track_q) begin
        track_q     <= 1'b1;
        track_tag_q <= req_tag;
        dead_q      <= key_clear;
      end else if (track_cpl || (req_take && req_tag == track_tag_q)) begin
        track_q <= 1'b0;
      end else if (key_clear) begin
        dead_q <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
      if (look_s2_q && atc_dma_an_valid) begin
        atc_clear_miss : assert (!atc_dma_an_hit);
      end
      if (stale_cpl || stale_cpl_q) begin
        atc_stale_drop : assert (!key_install);
      end
    end
  end

  // INDUCTION HELPERS
  // While the page is blocked no entry and no live request outside the send
  // queue holds it, and the followed request keeps its slot until answered.
  wire [SLOTS-1:0] slot_live;
  wire [ENTRIES-1:0] entry_key;
  wire [2:0] track_slot = track_tag_q[2:0];
  wire [4:0] track_gen = track_tag_q[7:3];

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      assign slot_live[g] = dut.u_slots.st_q[g] == ST_WAIT && !dut.u_slots.stale_q[g] &&
          dut.u_slots.func_q[g] == key_func && dut.u_slots.page_q[g] == key_page;
    end
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry
      assign entry_key[g] = dut.u_look.valid_q[g] && dut.u_look.func_q[g] == key_func &&
          dut.u_look.page_q[g] == key_page;
    end
  endgenerate

  wire track_held = dut.u_slots.st_q[track_slot] == ST_WAIT &&
      dut.u_slots.gen_q[track_slot] == track_gen;
  wire [2:0] req_slot = dut.u_slots.req_slot_q;

  always @(posedge clk) begin
    if (rst_n) begin
      atc_inv_blocked : assert (!blocked_q || (slot_live == '0 && entry_key == '0));
      atc_inv_rx : assert (!((dut.cpl_valid || dut.inv_valid) && rx_inside_q &&
          dut.u_rx.first_data_q));
      atc_inv_req : assert (!atc_txa_req_valid || (dut.u_slots.st_q[req_slot] == ST_SEND &&
          dut.u_slots.func_q[req_slot] == dut.u_slots.req_func_q &&
          dut.u_slots.gen_q[req_slot] == dut.u_slots.req_gen_q &&
          dut.u_slots.page_q[req_slot] == dut.u_slots.req_page_q));
      atc_inv_look : assert (!look_s1_q || (dut.u_look.s1_hit_q == '0 && !dut.u_look.s1_fwd_q));
      atc_inv_track : assert (!track_q || track_tag_q[9:8] == 2'd0);
      atc_inv_held : assert (!(track_q && track_held) || (
          dut.u_slots.func_q[track_slot] == key_func &&
          dut.u_slots.page_q[track_slot] == key_page &&
          (!dead_q || dut.u_slots.stale_q[track_slot])));
    end
  end

endmodule
