// INVALIDATION DRAIN AND CLEAR
// An invalidate completion leaves only once every write answered up to the
// cycle after its clear has retired. After the clear, a lookup of a page in
// its range misses until a request for the page is sent again, and the
// completion of a request sent before the clear installs nothing.
module cm_formal_atc_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         lk_valid,
    input logic         lk_ready,
    input logic [  1:0] lk_kind,
    input logic [  5:0] lk_func,
    input logic [ 51:0] lk_page,
    input logic         an_valid,
    input logic         an_hit,
    input logic [  7:0] an_seq,
    input logic [  7:0] oldest,
    input logic         inv_valid,
    input logic [  5:0] inv_func,
    input logic [  4:0] inv_itag,
    input logic [ 51:0] inv_page,
    input logic [ 51:0] inv_mask,
    input logic         inv_cpl_valid,
    input logic         inv_cpl_ready,
    input logic [127:0] inv_cpl_data,
    input logic         req_valid,
    input logic         req_ready,
    input logic [127:0] req_data,
    input logic         cpl_valid,
    input logic [  5:0] cpl_func,
    input logic [  9:0] cpl_tag,
    input logic         inst_keep,
    input logic [  5:0] inst_func,
    input logic [ 51:0] inst_page
);

  localparam logic [1:0] KIND_FINAL = 2'd1;
  localparam int ITAG_LO = 96;

  typedef struct {
    logic [5:0]  func;
    logic [51:0] page;
    logic [51:0] mask;
    longint      cycle;
  } range_t;

  typedef struct {
    logic [51:0] page;
    longint      cycle;
  } request_t;

  longint          now;
  logic   [   1:0] kind_s1;
  logic   [   1:0] kind_s2;
  logic            numbered;
  longint          given;
  longint          retired;
  logic   [   7:0] oldest_q;

  assign numbered = an_valid && an_hit && kind_s2 == KIND_FINAL;

  // Bounds of the invalidations still owed a completion, per function and ITag
  longint          bound          [int]                          [$];
  logic            arrived_q;
  int              arrived_key_q;
  range_t          ranges         [$];
  longint          last_request   [logic [57:0]];
  request_t        requests       [logic [15:0]];

  logic            look_s1_q;
  logic            look_s2_q;
  logic            stale_q;
  logic   [  57:0] stale_key_q;
  logic            stale_installed;
  logic            cpl_take;
  logic            drain_short;
  logic            drain_extra;
  longint          drain_bound;

  function automatic logic blocked_at(input logic [5:0] func, input logic [51:0] page,
                                      input longint since);
    blocked_at = 1'b0;
    foreach (ranges[i]) begin
      if (ranges[i].func == func && ((ranges[i].page ^ page) & ~ranges[i].mask) == '0 &&
          ranges[i].cycle >= since) begin
        blocked_at = 1'b1;
      end
    end
  endfunction

  // A page stays blocked by a clear until a request for it is sent later.
  function automatic logic blocked_now(input logic [5:0] func, input logic [51:0] page);
    longint fresh;
    fresh = last_request.exists({func, page}) ? last_request[{func, page}] : -1;
    blocked_now = 1'b0;
    foreach (ranges[i]) begin
      if (ranges[i].func == func && ((ranges[i].page ^ page) & ~ranges[i].mask) == '0 &&
          fresh <= ranges[i].cycle) begin
        blocked_now = 1'b1;
      end
    end
  endfunction

  assign cpl_take = inv_cpl_valid && inv_cpl_ready;

  // Lookups and completions are judged at the clock edge, against the clears
  // and requests seen before it.
  function automatic logic look_blocked(input logic [5:0] func, input logic [51:0] page);
    look_blocked = (inv_valid && inv_func == func && ((inv_page ^ page) & ~inv_mask) == '0) ||
        blocked_now(func, page);
  endfunction

  function automatic logic stale_at_cpl();
    request_t request;
    request = requests[{cpl_func, cpl_tag}];
    stale_at_cpl = blocked_at(cpl_func, request.page, request.cycle) ||
        (inv_valid && inv_func == cpl_func && ((inv_page ^ request.page) & ~inv_mask) == '0);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now           <= 0;
      kind_s1       <= 2'd0;
      kind_s2       <= 2'd0;
      given         <= 0;
      retired       <= 0;
      oldest_q      <= 8'd0;
      arrived_q     <= 1'b0;
      arrived_key_q <= 0;
      look_s1_q     <= 1'b0;
      look_s2_q     <= 1'b0;
      stale_q       <= 1'b0;
      stale_key_q   <= '0;
      stale_installed <= 1'b0;
      drain_short   <= 1'b0;
      drain_extra   <= 1'b0;
      drain_bound   <= 0;
      bound.delete();
      ranges.delete();
      last_request.delete();
      requests.delete();
    end else begin
      now         <= now + 1;
      kind_s1     <= (lk_valid && lk_ready) ? lk_kind : 2'd0;
      kind_s2     <= kind_s1;
      given       <= given + longint'(numbered);
      retired     <= retired + longint'(8'(oldest - oldest_q));
      oldest_q    <= oldest;
      look_s1_q   <= lk_valid && lk_ready && look_blocked(lk_func, lk_page);
      look_s2_q   <= look_s1_q;

      // a stale completion installs nothing in its cycle or the next
      stale_installed <= stale_q && inst_keep && {inst_func, inst_page} == stale_key_q;
      stale_q <= 1'b0;
      if (cpl_valid && requests.exists({cpl_func, cpl_tag}) && stale_at_cpl()) begin
        stale_q     <= 1'b1;
        stale_key_q <= {cpl_func, requests[{cpl_func, cpl_tag}].page};
        if (inst_keep && {inst_func, inst_page} == {cpl_func, requests[{cpl_func, cpl_tag}].page})
        begin
          stale_installed <= 1'b1;
        end
      end

      // drain bound: every write answered up to the cycle after the clear
      arrived_q     <= inv_valid;
      arrived_key_q <= {inv_func, inv_itag};
      if (arrived_q) begin
        bound[arrived_key_q].push_back(given + longint'(numbered));
      end
      drain_short <= 1'b0;
      drain_extra <= 1'b0;
      if (cpl_take) begin
        for (int t = 0; t < 32; t++) begin
          if (inv_cpl_data[ITAG_LO+t]) begin
            int key;
            key = {inv_cpl_data[5:0], 5'(t)};
            if (!bound.exists(key) || bound[key].size() == 0) begin
              drain_extra <= 1'b1;
            end else begin
              if (retired + longint'(8'(oldest - oldest_q)) < bound[key][0]) begin
                drain_short <= 1'b1;
                drain_bound <= bound[key][0];
              end
              void'(bound[key].pop_front());
            end
          end
        end
      end

      // clears, requests and completions
      if (inv_valid) begin
        ranges.push_back('{inv_func, inv_page, inv_mask, now});
      end
      if (req_valid && req_ready) begin
        last_request[{req_data[5:0], req_data[127:76]}] = now;
        requests[{req_data[5:0], req_data[15:6]}] = '{req_data[127:76], now};
      end
      if (cpl_valid) begin
        requests.delete({cpl_func, cpl_tag});
      end
    end
  end

  a_atc_number_order :
  assert property (@(posedge clk) disable iff (!rst_n) numbered |-> an_seq == given[7:0])
  else $error("cm_atc: write number %0d, %0d given before it", an_seq, given);

  a_atc_drain_one :
  assert property (@(posedge clk) disable iff (!rst_n) !drain_extra)
  else $error("cm_atc: invalidate completion with no invalidation owed one");

  a_atc_drain_done :
  assert property (@(posedge clk) disable iff (!rst_n) !drain_short)
  else $error("cm_atc: invalidate completion before write %0d retired", drain_bound - 1);

  a_atc_clear_miss :
  assert property (@(posedge clk) disable iff (!rst_n) look_s2_q && an_valid |-> !an_hit)
  else $error("cm_atc: lookup hit a page cleared with no request sent since");

  a_atc_stale_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_installed)
  else $error("cm_atc: completion of a request sent before its clear installed");

endmodule

bind cm_atc cm_formal_atc_sva u_cm_formal_atc_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lk_valid(dma_atc_lk_valid),
    .lk_ready(atc_dma_lk_ready),
    .lk_kind(dma_atc_lk_kind),
    .lk_func(dma_atc_lk_func),
    .lk_page(dma_atc_lk_page),
    .an_valid(atc_dma_an_valid),
    .an_hit(atc_dma_an_hit),
    .an_seq(atc_dma_an_seq),
    .oldest(dma_atc_oldest),
    .inv_valid(inv_valid),
    .inv_func(inv_func),
    .inv_itag(inv_itag),
    .inv_page(inv_page),
    .inv_mask(inv_mask),
    .inv_cpl_valid(atc_txa_inv_valid),
    .inv_cpl_ready(txa_atc_inv_ready),
    .inv_cpl_data(atc_txa_inv_data),
    .req_valid(atc_txa_req_valid),
    .req_ready(txa_atc_req_ready),
    .req_data(atc_txa_req_data),
    .cpl_valid(cpl_valid),
    .cpl_func(cpl_func),
    .cpl_tag(cpl_tag),
    .inst_keep(inst_keep),
    .inst_func(inst_func),
    .inst_page(inst_page)
);
