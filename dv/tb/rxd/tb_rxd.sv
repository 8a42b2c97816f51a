`timescale 1ns / 1ps

module tb_rxd;

  localparam int NFUNC = 33;
  localparam int WATCHDOG = 200000;

  localparam logic [2:0] ST_SC = 3'b000;
  localparam logic [2:0] ST_UR = 3'b001;
  localparam logic [2:0] ST_CA = 3'b100;

  localparam logic [2:0] E_UR = 3'd0;
  localparam logic [2:0] E_CA = 3'd1;
  localparam logic [2:0] E_POISON = 3'd2;
  localparam logic [2:0] E_MALF = 3'd3;
  localparam logic [2:0] E_CORR = 3'd5;
  localparam logic [2:0] E_UNCORR = 3'd6;

  localparam int CD_FLR = 66;  // completion descriptor: request taken in FLR

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.041 clk = !clk;

  // DUT SIGNALS
  logic         rx_valid;
  logic         rx_ready;
  logic         rx_sop;
  logic         rx_eop;
  logic [127:0] rx_data;
  logic [  5:0] rx_func;
  logic         rx_np_ok;

  logic         rb_valid;
  logic         rb_write;
  logic [  5:0] rb_func;
  logic [ 15:0] rb_addr;
  logic [ 31:0] rb_wdata;
  logic [  3:0] rb_be;
  logic         ctl_rb_hit;
  logic [ 31:0] ctl_rb_rdata;
  logic         sfe_rb_hit;
  logic [ 31:0] sfe_rb_rdata;
  logic         cnd_rb_hit;
  logic [ 31:0] cnd_rb_rdata;
  logic         pool_rb_hit;
  logic [ 31:0] pool_rb_rdata;
  logic         hrt_rb_hit;
  logic [ 31:0] hrt_rb_rdata;
  logic         idle_rb_hit = 1'b0;  // dma, msix and atc
  logic [ 31:0] idle_rb_rdata = '0;

  logic         rxd_hrt_valid;
  logic         hrt_rxd_ready;
  logic [  5:0] rxd_hrt_func;
  logic [ 15:0] rxd_hrt_rid;
  logic [  9:0] rxd_hrt_tag;
  logic [  2:0] rxd_hrt_tc;
  logic [  2:0] rxd_hrt_attr;
  logic [  4:0] rxd_hrt_len;
  logic [  6:0] rxd_hrt_la;
  logic [ 11:0] rxd_hrt_bc;
  logic [ 11:0] rxd_hrt_arrival;
  logic [ 11:0] rxd_time;

  logic         rxd_txa_valid;
  logic         txa_rxd_ready;
  logic         rxd_txa_sop;
  logic         rxd_txa_eop;
  logic [127:0] rxd_txa_data;

  logic         rxd_atc_valid;
  logic         atc_rxd_ready;
  logic         rxd_atc_sop;
  logic         rxd_atc_eop;
  logic [127:0] rxd_atc_data;
  logic [  5:0] rxd_atc_func;

  logic [ 32:0] ctl_func_ok;
  logic         ctl_ready;
  logic         rxd_ctl_err_valid;
  logic [  5:0] rxd_ctl_err_func;
  logic [  2:0] rxd_ctl_err_type;
  logic [127:0] rxd_ctl_err_hdr;

  logic [ 32:0] flr_req;
  logic [ 32:0] flr_done;
  logic         vf_enable;
  logic [  5:0] num_vfs;
  logic [ 15:0] pf_rid;
  logic [ 15:0] first_vf_offset;
  logic [ 15:0] vf_stride;
  logic         err_valid;
  logic         err_ready;
  logic [  5:0] err_func;
  logic [  2:0] err_type;
  logic         err_hdr_valid;
  logic         err_overflow;
  logic [127:0] err_hdr;
  logic [527:0] ctl_rid;
  logic [ 32:0] ctl_flr_busy;
  logic [ 32:0] hrt_flr_done;
  logic [ 32:0] pool_flr_done;
  logic [ 32:0] txa_ctl_pending;
  logic         pool_ctl_ded_valid;
  logic [  5:0] pool_ctl_ded_func;
  logic         cnd_ctl_kat_fail;
  logic         ctl_msix_err;

  // DUT
  cm_rxd u_rxd (
      .clk              (clk),
      .rst_n            (rst_n),
      .rx_valid         (rx_valid),
      .rx_ready         (rx_ready),
      .rx_sop           (rx_sop),
      .rx_eop           (rx_eop),
      .rx_data          (rx_data),
      .rx_func          (rx_func),
      .rx_np_ok         (rx_np_ok),
      .rb_valid         (rb_valid),
      .rb_write         (rb_write),
      .rb_func          (rb_func),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_be            (rb_be),
      .ctl_rb_hit       (ctl_rb_hit),
      .ctl_rb_rdata     (ctl_rb_rdata),
      .sfe_rb_hit       (sfe_rb_hit),
      .sfe_rb_rdata     (sfe_rb_rdata),
      .cnd_rb_hit       (cnd_rb_hit),
      .cnd_rb_rdata     (cnd_rb_rdata),
      .pool_rb_hit      (pool_rb_hit),
      .pool_rb_rdata    (pool_rb_rdata),
      .hrt_rb_hit       (hrt_rb_hit),
      .hrt_rb_rdata     (hrt_rb_rdata),
      .dma_rb_hit       (idle_rb_hit),
      .dma_rb_rdata     (idle_rb_rdata),
      .msix_rb_hit      (idle_rb_hit),
      .msix_rb_rdata    (idle_rb_rdata),
      .atc_rb_hit       (idle_rb_hit),
      .atc_rb_rdata     (idle_rb_rdata),
      .rxd_hrt_valid    (rxd_hrt_valid),
      .hrt_rxd_ready    (hrt_rxd_ready),
      .rxd_hrt_func     (rxd_hrt_func),
      .rxd_hrt_rid      (rxd_hrt_rid),
      .rxd_hrt_tag      (rxd_hrt_tag),
      .rxd_hrt_tc       (rxd_hrt_tc),
      .rxd_hrt_attr     (rxd_hrt_attr),
      .rxd_hrt_len      (rxd_hrt_len),
      .rxd_hrt_la       (rxd_hrt_la),
      .rxd_hrt_bc       (rxd_hrt_bc),
      .rxd_hrt_arrival  (rxd_hrt_arrival),
      .rxd_time         (rxd_time),
      .rxd_txa_valid    (rxd_txa_valid),
      .txa_rxd_ready    (txa_rxd_ready),
      .rxd_txa_sop      (rxd_txa_sop),
      .rxd_txa_eop      (rxd_txa_eop),
      .rxd_txa_data     (rxd_txa_data),
      .rxd_atc_valid    (rxd_atc_valid),
      .atc_rxd_ready    (atc_rxd_ready),
      .rxd_atc_sop      (rxd_atc_sop),
      .rxd_atc_eop      (rxd_atc_eop),
      .rxd_atc_data     (rxd_atc_data),
      .rxd_atc_func     (rxd_atc_func),
      .ctl_func_ok      (ctl_func_ok),
      .ctl_flr_busy     (ctl_flr_busy),
      .ctl_ready        (ctl_ready),
      .rxd_ctl_err_valid(rxd_ctl_err_valid),
      .rxd_ctl_err_func (rxd_ctl_err_func),
      .rxd_ctl_err_type (rxd_ctl_err_type),
      .rxd_ctl_err_hdr  (rxd_ctl_err_hdr)
  );

  cm_ctl u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .flr_req           (flr_req),
      .flr_done          (flr_done),
      .vf_enable         (vf_enable),
      .num_vfs           (num_vfs),
      .pf_rid            (pf_rid),
      .first_vf_offset   (first_vf_offset),
      .vf_stride         (vf_stride),
      .err_valid         (err_valid),
      .err_ready         (err_ready),
      .err_func          (err_func),
      .err_type          (err_type),
      .err_hdr_valid     (err_hdr_valid),
      .err_overflow      (err_overflow),
      .err_hdr           (err_hdr),
      .ctl_rid           (ctl_rid),
      .ctl_ready         (ctl_ready),
      .ctl_func_ok       (ctl_func_ok),
      .ctl_flr_busy      (ctl_flr_busy),
      .hrt_flr_done      (hrt_flr_done),
      .pool_flr_done     (pool_flr_done),
      .dma_flr_done      ({33{1'b1}}),
      .msix_flr_done     ({33{1'b1}}),
      .txa_ctl_pending   (txa_ctl_pending),
      .rxd_ctl_err_valid (rxd_ctl_err_valid),
      .rxd_ctl_err_func  (rxd_ctl_err_func),
      .rxd_ctl_err_type  (rxd_ctl_err_type),
      .rxd_ctl_err_hdr   (rxd_ctl_err_hdr),
      .atc_ctl_err_valid (1'b0),
      .atc_ctl_err_func  (6'd0),
      .atc_ctl_err_hdr   (128'b0),
      .pool_ctl_ded_valid(pool_ctl_ded_valid),
      .pool_ctl_ded_func (pool_ctl_ded_func),
      .cnd_ctl_kat_fail  (cnd_ctl_kat_fail),
      .ctl_msix_err      (ctl_msix_err),
      .rb_valid          (rb_valid),
      .rb_write          (rb_write),
      .rb_wdata          (rb_wdata),
      .rb_be             (rb_be),
      .rb_func           (rb_func),
      .rb_addr           (rb_addr),
      .ctl_rb_hit        (ctl_rb_hit),
      .ctl_rb_rdata      (ctl_rb_rdata)
  );

  // REGISTER RESPONDERS
  // Stand-ins for the other units: a few read-only values and two RW arrays
  // (POOL_CFG and HRT_CFG) stored whole, without the units' range limits.
  logic [31:0] pool_cfg   [NFUNC];
  logic [31:0] hrt_cfg    [NFUNC];
  int          bus_writes;
  int          bus_accesses;

  function automatic logic [31:0] merge_be(logic [31:0] old, logic [31:0] val, logic [3:0] be);
    for (int b = 0; b < 4; b++) begin
      if (be[b]) old[8*b+:8] = val[8*b+:8];
    end
    return old;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_rb_hit    <= 1'b0;
      sfe_rb_rdata  <= '0;
      cnd_rb_hit    <= 1'b0;
      cnd_rb_rdata  <= '0;
      pool_rb_hit   <= 1'b0;
      pool_rb_rdata <= '0;
      hrt_rb_hit    <= 1'b0;
      hrt_rb_rdata  <= '0;
      for (int f = 0; f < NFUNC; f++) begin
        pool_cfg[f] <= 32'h0000_4008;
        hrt_cfg[f]  <= 32'h0000_0002;
      end
    end else begin
      sfe_rb_hit    <= 1'b0;
      sfe_rb_rdata  <= '0;
      cnd_rb_hit    <= 1'b0;
      cnd_rb_rdata  <= '0;
      pool_rb_hit   <= 1'b0;
      pool_rb_rdata <= '0;
      hrt_rb_hit    <= 1'b0;
      hrt_rb_rdata  <= '0;
      if (rb_valid) begin
        if (rb_addr == 16'h0010) begin
          sfe_rb_hit   <= 1'b1;
          sfe_rb_rdata <= rb_write ? '0 : 32'h0000_0055 ^ rb_func;
        end
        if (rb_addr == 16'h0004) begin
          pool_rb_hit   <= 1'b1;
          pool_rb_rdata <= rb_write ? '0 : 32'h0000_0100 + rb_func;
        end
        if (rb_addr == 16'h0014) begin
          hrt_rb_hit   <= 1'b1;
          hrt_rb_rdata <= rb_write ? '0 : 32'h0000_A000 + rb_func;
        end
        if (rb_func == 0 && rb_addr == 16'h4504) begin
          cnd_rb_hit   <= 1'b1;
          cnd_rb_rdata <= rb_write ? '0 : 32'h0000_0002;
        end
        if (rb_func == 0 && rb_addr >= 16'h4700 && rb_addr < 16'h4700 + 4 * NFUNC) begin
          pool_rb_hit <= 1'b1;
          if (rb_write)
            pool_cfg[(rb_addr-16'h4700)>>2] <= merge_be(
                pool_cfg[(rb_addr-16'h4700)>>2], rb_wdata, rb_be
            );
          else pool_rb_rdata <= pool_cfg[(rb_addr-16'h4700)>>2];
        end
        if (rb_func == 0 && rb_addr >= 16'h4800 && rb_addr < 16'h4800 + 4 * NFUNC) begin
          hrt_rb_hit <= 1'b1;
          if (rb_write)
            hrt_cfg[(rb_addr-16'h4800)>>2] <= merge_be(
                hrt_cfg[(rb_addr-16'h4800)>>2], rb_wdata, rb_be
            );
          else hrt_rb_rdata <= hrt_cfg[(rb_addr-16'h4800)>>2];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rb_valid && rb_write) bus_writes <= bus_writes + 1;
    if (rst_n && rb_valid) bus_accesses <= bus_accesses + 1;
  end

  // FLR PARTNERS
  // The pool reports its zeroize done a fixed time after ctl_flr_busy rises,
  // and the tracker can be held back per function.
  int          pool_delay[NFUNC];
  logic [32:0] hrt_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NFUNC; f++) begin
        pool_delay[f]    <= 0;
        pool_flr_done[f] <= 1'b0;
      end
    end else begin
      for (int f = 0; f < NFUNC; f++) begin
        pool_delay[f]    <= ctl_flr_busy[f] ? pool_delay[f] + 1 : 0;
        pool_flr_done[f] <= ctl_flr_busy[f] && (pool_delay[f] >= 40 + f);
      end
    end
  end

  assign hrt_flr_done    = ~hrt_hold;
  assign txa_ctl_pending = '0;

  // SINKS
  typedef struct {
    logic [127:0] desc;
    logic [63:0]  payload;
  } cpl_t;

  typedef struct {
    logic [5:0]   func;
    logic [2:0]   etype;
    logic         hdr_valid;
    logic         overflow;
    logic [127:0] hdr;
  } err_t;

  typedef struct {
    logic [5:0]  func;
    logic [15:0] rid;
    logic [9:0]  tag;
    logic [4:0]  len;
    logic [6:0]  la;
    logic [11:0] bc;
    logic [11:0] arrival;
  } hrt_t;

  cpl_t         cpl_q    [$];
  err_t         err_q    [$];
  hrt_t         hrt_q    [$];
  logic [127:0] atc_q    [$];
  logic [127:0] txa_desc;
  logic         txa_mid;

  always @(posedge clk) begin
    if (!rst_n) begin
      txa_mid <= 1'b0;
    end else begin
      if (rxd_txa_valid && txa_rxd_ready) begin
        if (rxd_txa_sop && rxd_txa_eop) begin
          cpl_q.push_back('{rxd_txa_data, 64'b0});
        end else if (rxd_txa_sop) begin
          txa_desc <= rxd_txa_data;
          txa_mid  <= 1'b1;
        end else begin
          cpl_q.push_back('{txa_desc, rxd_txa_data[63:0]});
          txa_mid <= 1'b0;
        end
      end
      if (err_valid && err_ready) begin
        err_q.push_back('{err_func, err_type, err_hdr_valid, err_overflow, err_hdr});
      end
      if (rxd_hrt_valid && hrt_rxd_ready) begin
        hrt_q.push_back('{rxd_hrt_func, rxd_hrt_rid, rxd_hrt_tag, rxd_hrt_len, rxd_hrt_la,
                        rxd_hrt_bc, rxd_hrt_arrival});
      end
      if (rxd_atc_valid && atc_rxd_ready) begin
        atc_q.push_back(rxd_atc_data);
      end
    end
  end

  // CHECK COUNTERS
  int checks;
  int errors;

  task automatic fail(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endtask

  task automatic check(bit cond, string msg);
    checks++;
    if (!cond) fail(msg);
  endtask

  // WATCHDOG
  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  // HEADER BUILDERS
  logic [31:0] payload      [$];
  logic [11:0] last_arrival;
  int          tag_next;

  function automatic logic [127:0] mk_mem(bit write, bit four, logic [63:0] addr, int len,
                                          logic [3:0] fbe, logic [3:0] lbe, logic [9:0] tag);
    logic [31:0] dw0, dw1, dw2, dw3;
    dw0 = '0;
    dw0[31:29] = {1'b0, write, four};
    dw0[23] = tag[9];
    dw0[19] = tag[8];
    dw0[22:20] = 3'd2;
    dw0[13:12] = 2'b01;
    dw0[9:0] = len[9:0];
    dw1 = {16'hBEEF, tag[7:0], lbe, fbe};
    if (four) begin
      dw2 = addr[63:32];
      dw3 = {addr[31:2], 2'b00};
    end else begin
      dw2 = {addr[31:2], 2'b00};
      dw3 = '0;
    end
    return {dw3, dw2, dw1, dw0};
  endfunction

  function automatic logic [127:0] mk_raw(logic [2:0] fmt, logic [4:0] tlp_type, int len,
                                          logic [31:0] dw1, logic [31:0] dw2, logic [31:0] dw3);
    logic [31:0] dw0;
    dw0 = '0;
    dw0[31:29] = fmt;
    dw0[28:24] = tlp_type;
    dw0[9:0] = len[9:0];
    return {dw3, dw2, dw1, dw0};
  endfunction

  // End-End prefixes: PASID, extended TPH, then two vendor prefixes
  function automatic logic [127:0] mk_prefixes(int n);
    logic [31:0] kinds[4] = '{32'h9100_2345, 32'h9000_0011, 32'h9E00_00A5, 32'h9F12_3456};
    logic [127:0] beat_data;
    beat_data = '0;
    for (int i = 0; i < n && i < 4; i++) beat_data[32*i+:32] = kinds[i];
    return beat_data;
  endfunction

  // RX DRIVER
  // Beats change at the falling edge. rx_ready comes from flops only, so its
  // value there is the one the next rising edge samples.
  bit          ready_seen;
  logic [11:0] time_seen;

  always @(negedge clk) begin
    ready_seen = rx_ready;
    time_seen  = rxd_time;
  end

  // Sends a header and data_beats beats of the payload queue, behind a prefix
  // beat when prefixes is not zero; records the rxd_time of the header
  // handshake as the reference arrival stamp.
  task automatic send(logic [127:0] hdr, int data_beats, logic [5:0] func, int prefixes = 0);
    int lead = (prefixes != 0) ? 1 : 0;
    for (int b = 0; b <= lead + data_beats; b++) begin
      logic [127:0] beat_data;
      beat_data = (b < lead) ? mk_prefixes(prefixes) : hdr;
      if (b > lead) begin
        for (int d = 0; d < 4; d++) begin
          int idx = (b - lead - 1) * 4 + d;
          beat_data[32*d+:32] = (idx < payload.size()) ? payload[idx] : 32'h0;
        end
      end
      @(negedge clk);
      rx_valid = 1'b1;
      rx_sop   = (b == 0);
      rx_eop   = (b == lead + data_beats);
      rx_func  = func;
      rx_data  = beat_data;
      do @(posedge clk); while (!ready_seen);
      if (b == lead) last_arrival = time_seen;
    end
    rx_valid <= 1'b0;
    rx_sop   <= 1'b0;
    rx_eop   <= 1'b0;
  endtask

  task automatic settle(int n = 30);
    repeat (n) @(posedge clk);
  endtask

  function automatic int beats_for(int len);
    return (len + 3) / 4;
  endfunction

  // REFERENCE BYTE COUNT AND LOWER ADDRESS
  // Walks the byte enables of the whole request, as the Base Specification
  // describes a read's returned bytes.
  function automatic void ref_bc_la(logic [63:0] addr, int len, logic [3:0] fbe, logic [3:0] lbe,
                                    output int bc, output int la);
    int first = -1;
    int last = -1;
    for (int i = 0; i < len * 4; i++) begin
      bit en;
      if (i < 4) en = fbe[i];
      else if (i >= (len - 1) * 4) en = lbe[i-(len-1)*4];
      else en = 1'b1;
      if (len == 1) en = fbe[i];
      if (en) begin
        if (first < 0) first = i;
        last = i;
      end
    end
    if (first < 0) begin
      bc = 1;
      la = {addr[6:2], 2'b00};
    end else begin
      bc = last - first + 1;
      la = {addr[6:2], 2'b00} + first;
    end
  endfunction

  // CASE CHECK
  // Every case ends with its completions, tracker requests and error records
  // counted against what the specification asks for.
  task automatic expect_case(string name, int n_cpl, logic [2:0] status, int n_err,
                             logic [2:0] etype, logic [127:0] hdr, logic [5:0] func,
                             bit in_flr = 0);
    settle();
    check(cpl_q.size() == n_cpl, $sformatf(
          "%s: %0d completions, expected %0d", name, cpl_q.size(), n_cpl));
    if (n_cpl == 1 && cpl_q.size() == 1) begin
      check(cpl_q[0].desc[40:38] == status, $sformatf(
            "%s: status %b, expected %b", name, cpl_q[0].desc[40:38], status));
      check(cpl_q[0].desc[21:6] == hdr[63:48], $sformatf("%s: requester ID", name));
      check(cpl_q[0].desc[31:22] == {hdr[23], hdr[19], hdr[47:40]}, $sformatf("%s: tag", name));
      check(cpl_q[0].desc[5:0] == func, $sformatf("%s: completer function", name));
      check(cpl_q[0].desc[CD_FLR] == in_flr, $sformatf(
            "%s: FLR flag %b, expected %b", name, cpl_q[0].desc[CD_FLR], in_flr));
    end
    check(err_q.size() == n_err, $sformatf(
          "%s: %0d error records, expected %0d", name, err_q.size(), n_err));
    if (n_err == 1 && err_q.size() == 1) begin
      check(err_q[0].etype == etype, $sformatf(
            "%s: error type %0d, expected %0d", name, err_q[0].etype, etype));
      check(err_q[0].hdr_valid && !err_q[0].overflow && err_q[0].hdr == hdr, $sformatf(
            "%s: error header", name));
      check(err_q[0].func == func, $sformatf("%s: error function", name));
    end
    check(hrt_q.size() == 0, $sformatf("%s: unexpected tracker request", name));
    cpl_q.delete();
    err_q.delete();
    atc_q.delete();
  endtask

  function automatic logic [9:0] new_tag();
    tag_next = (tag_next + 37) % 1024;
    return tag_next[9:0];
  endfunction

  // REGISTER ACCESS HELPERS
  task automatic reg_write(logic [5:0] func, logic [15:0] off, int len, logic [63:0] data,
                           logic [3:0] fbe, logic [3:0] lbe);
    payload.delete();
    payload.push_back(data[31:0]);
    if (len == 2) payload.push_back(data[63:32]);
    send(mk_mem(1, 0, {48'h0, off}, len, fbe, lbe, 0), 1, func);
  endtask

  task automatic reg_read(logic [5:0] func, logic [15:0] off, int len, logic [3:0] fbe,
                          logic [3:0] lbe, output logic [2:0] status, output logic [63:0] data,
                          output logic [127:0] desc);
    logic [127:0] hdr;
    hdr = mk_mem(0, 0, {48'h0, off}, len, fbe, lbe, new_tag());
    send(hdr, 0, func);
    settle();
    if (cpl_q.size() != 1) begin
      fail($sformatf("read of %h: %0d completions", off, cpl_q.size()));
      status = 3'bx;
      data   = 'x;
      desc   = 'x;
    end else begin
      status = cpl_q[0].desc[40:38];
      data   = cpl_q[0].payload;
      desc   = cpl_q[0].desc;
      check(desc[31:22] == {hdr[23], hdr[19], hdr[47:40]}, "register read tag");
    end
    cpl_q.delete();
  endtask

  task automatic read_expect(logic [5:0] func, logic [15:0] off, int len, logic [63:0] exp,
                             string name);
    logic [  2:0] status;
    logic [ 63:0] data;
    logic [127:0] desc;
    reg_read(func, off, len, 4'hF, (len == 2) ? 4'hF : 4'h0, status, data, desc);
    check(status == ST_SC, $sformatf("%s: status %b", name, status));
    check(desc[64:60] == len, $sformatf("%s: length %0d", name, desc[64:60]));
    check(data == exp, $sformatf("%s: read %h, expected %h", name, data, exp));
  endtask

  // SECTIONS
  task automatic test_rid();
    int offsets[3] = '{1, 16'h0100, 16'hFFF0};
    int strides[3] = '{1, 2, 16'h0011};
    int vfs[4] = '{1, 2, 17, 32};
    for (int c = 0; c < 3; c++) begin
      vf_enable <= 1'b0;
      @(posedge clk);
      pf_rid          <= 16'h0300 + c;
      first_vf_offset <= offsets[c];
      vf_stride       <= strides[c];
      repeat (40) @(posedge clk);
      foreach (vfs[i]) begin
        logic [15:0] rid;
        rid = 16'(16'h0300 + c + offsets[c] + (vfs[i] - 1) * strides[c]);
        check(ctl_rid[16*vfs[i]+:16] == rid, $sformatf("ctl_rid of VF %0d within 40 cycles", vfs[i]
              ));
      end
      vf_enable <= 1'b1;
      num_vfs   <= 6'd32;
      repeat (150) @(posedge clk);
      read_expect(0, 16'h0000, 1, {32'h0, 16'h0300 + c, 16'h0000}, "FN_ID PF");
      foreach (vfs[i]) begin
        logic [15:0] rid;
        rid = 16'(16'h0300 + c + offsets[c] + (vfs[i] - 1) * strides[c]);
        read_expect(vfs[i], 16'h0000, 1, {32'h0, rid, 10'b0, 6'(vfs[i])}, $sformatf(
                    "FN_ID VF %0d", vfs[i]));
      end
    end
  endtask

  task automatic test_registers();
    logic [  2:0] status;
    logic [ 63:0] data;
    logic [127:0] desc;
    int bc, la;
    int writes_before;

    read_expect(0, 16'h4000, 1, 64'h434D_4550, "GLB_ID");
    read_expect(3, 16'h0004, 1, 64'h103, "FN_LEVEL VF 3");
    read_expect(3, 16'h0010, 2, {32'hA003, 32'h56}, "FN_HEALTH and FN_READS");

    // 1-DW and 2-DW writes with byte enables
    reg_write(0, 16'h4704, 1, 64'h1122_3344, 4'hF, 4'h0);
    read_expect(0, 16'h4704, 1, 64'h1122_3344, "POOL_CFG 1 after write");
    reg_write(0, 16'h4704, 1, 64'hAABB_CCDD, 4'b0101, 4'h0);
    read_expect(0, 16'h4704, 1, 64'h11BB_33DD, "POOL_CFG 1 after partial write");
    writes_before = bus_writes;
    reg_write(0, 16'h4808, 2, 64'h5555_6666_7777_8888, 4'hF, 4'b0011);
    settle(10);
    check(bus_writes - writes_before == 2, "2-DW write makes two bus accesses");
    read_expect(0, 16'h4808, 2, 64'h0000_6666_7777_8888, "HRT_CFG 2 and 3 after 2-DW write");
    reg_write(0, 16'h480C, 2, 64'h0000_0009_0000_0008, 4'hF, 4'hF);
    read_expect(0, 16'h480C, 2, 64'h0000_0009_0000_0008, "HRT_CFG 3 and 4, odd DW start");

    // byte count and lower address of partial reads
    begin
      logic [3:0] fbes[6] = '{4'b0001, 4'b0110, 4'b1000, 4'b0000, 4'b1100, 4'b1111};
      foreach (fbes[i]) begin
        reg_read(0, 16'h4704, 1, fbes[i], 4'h0, status, data, desc);
        ref_bc_la(64'h4704, 1, fbes[i], 4'h0, bc, la);
        check(status == ST_SC && desc[64:60] == 1, $sformatf("partial read fbe %b", fbes[i]));
        check(desc[59:48] == bc && desc[47:41] == la, $sformatf(
              "fbe %b: bc %0d la %h, expected %0d %h", fbes[i], desc[59:48], desc[47:41], bc, la));
        check(data[31:0] == 32'h11BB_33DD, "partial read returns the whole DW");
      end
      reg_read(0, 16'h4808, 2, 4'b1100, 4'b0011, status, data, desc);
      ref_bc_la(64'h4808, 2, 4'b1100, 4'b0011, bc, la);
      check(desc[59:48] == bc && desc[47:41] == la, "2-DW partial read bc and la");
      check(status == ST_SC && data == 64'h0000_0008_7777_8888, "2-DW partial read data");
    end
  endtask

  task automatic test_error_table();
    logic [127:0] hdr;

    // malformed: too few data beats
    payload = '{32'h1, 32'h2, 32'h3, 32'h4, 32'h5};
    hdr = mk_mem(1, 0, 64'h4700, 5, 4'hF, 4'hF, 0);
    send(hdr, 1, 0);
    expect_case("MWr short of data", 0, ST_UR, 1, E_MALF, hdr, 0);

    // malformed: data beats on a read
    hdr = mk_mem(0, 0, 64'h4700, 1, 4'hF, 4'h0, new_tag());
    send(hdr, 1, 0);
    expect_case("MRd with data", 1, ST_UR, 1, E_MALF, hdr, 0);

    // malformed: 4 KiB crossing
    hdr = mk_mem(0, 0, 64'h0FFC, 2, 4'hF, 4'hF, new_tag());
    send(hdr, 0, 0);
    expect_case("MRd across 4 KiB", 1, ST_UR, 1, E_MALF, hdr, 0);

    // malformed: byte enables
    hdr = mk_mem(0, 0, 64'h4700, 1, 4'hF, 4'h3, new_tag());
    send(hdr, 0, 0);
    expect_case("MRd 1 DW with last BE", 1, ST_UR, 1, E_MALF, hdr, 0);
    hdr = mk_mem(0, 0, 64'h1004, 3, 4'b1010, 4'hF, new_tag());
    send(hdr, 0, 1);
    expect_case("MRd 3 DW with holes", 1, ST_UR, 1, E_MALF, hdr, 1);

    // malformed: a prefix beat with no header, and malformed before poisoned
    hdr = mk_raw(3'b100, 5'b10000, 0, 0, 0, 0);
    send(hdr, 0, 0);
    expect_case("prefix beat alone", 0, ST_UR, 1, E_MALF, hdr, 0);
    hdr = mk_mem(0, 0, 64'h0FFC, 2, 4'hF, 4'hF, new_tag());
    hdr[14] = 1'b1;
    send(hdr, 0, 0);
    expect_case("poisoned and malformed", 1, ST_UR, 1, E_MALF, hdr, 0);

    // poisoned
    hdr = mk_mem(0, 0, 64'h4700, 1, 4'hF, 4'h0, new_tag());
    hdr[14] = 1'b1;
    send(hdr, 0, 0);
    expect_case("poisoned MRd", 1, ST_UR, 1, E_POISON, hdr, 0);
    payload = '{32'hDEAD};
    hdr = mk_mem(1, 0, 64'h4700, 1, 4'hF, 4'h0, 0);
    hdr[14] = 1'b1;
    send(hdr, 1, 0);
    expect_case("poisoned MWr", 0, ST_UR, 1, E_POISON, hdr, 0);
    read_expect(0, 16'h4700, 1, 64'h4008, "POOL_CFG 0 untouched by poisoned write");

    // unsupported
    hdr = mk_raw(3'b000, 5'b00010, 1, {16'h0101, 8'h22, 8'h0F}, 32'h100, 0);
    send(hdr, 0, 0);
    expect_case("IO read", 1, ST_UR, 1, E_UR, hdr, 0);
    hdr = mk_raw(3'b000, 5'b00100, 1, {16'h0101, 8'h23, 8'h0F}, 32'h0, 0);
    send(hdr, 0, 2);
    expect_case("CfgRd0", 1, ST_UR, 1, E_UR, hdr, 2);
    hdr = mk_raw(3'b001, 5'b10000, 0, {16'h0101, 8'h00, 8'h7E}, 0, 0);
    send(hdr, 0, 0);
    expect_case("vendor message", 0, ST_UR, 1, E_UR, hdr, 0);
    hdr = mk_raw(3'b000, 5'b00001, 1, {16'h0101, 8'h24, 8'h0F}, 32'h4700, 0);
    send(hdr, 0, 0);
    expect_case("MRdLk", 1, ST_UR, 1, E_UR, hdr, 0);

    // function that does not exist, and before the access rule
    num_vfs <= 6'd4;
    settle(4);
    hdr = mk_mem(0, 0, 64'h0000, 1, 4'hF, 4'h0, new_tag());
    send(hdr, 0, 5);
    expect_case("MRd to VF 5 of 4", 1, ST_UR, 1, E_UR, hdr, 5);
    hdr = mk_mem(0, 0, 64'h0000, 3, 4'hF, 4'hF, new_tag());
    send(hdr, 0, 9);
    expect_case("3-DW MRd to missing VF 9", 1, ST_UR, 1, E_UR, hdr, 9);
    num_vfs <= 6'd32;
    settle(4);

    // unmapped
    hdr = mk_mem(0, 0, 64'h0040, 1, 4'hF, 4'h0, new_tag());
    send(hdr, 0, 4);
    expect_case("MRd unmapped", 1, ST_UR, 1, E_UR, hdr, 4);
    hdr = mk_mem(0, 0, 64'h400C, 2, 4'hF, 4'hF, new_tag());
    send(hdr, 0, 0);
    expect_case("2-DW MRd, second DW unmapped", 1, ST_UR, 1, E_UR, hdr, 0);
    payload = '{32'h1234};
    hdr = mk_mem(1, 0, 64'h5000, 1, 4'hF, 4'h0, 0);
    send(hdr, 1, 0);
    expect_case("MWr unmapped", 0, ST_UR, 1, E_UR, hdr, 0);
    hdr = mk_mem(0, 0, 64'h2008, 2, 4'hF, 4'hF, new_tag());
    send(hdr, 0, 6);
    expect_case("MSI-X table QW read", 1, ST_UR, 1, E_UR, hdr, 6);
    hdr = mk_mem(0, 1, 64'h0000_0001_0000_3000, 1, 4'h3, 4'h0, new_tag());
    send(hdr, 0, 0);
    expect_case("PBA DW read, 4-DW header", 1, ST_UR, 1, E_UR, hdr, 0);

    // access rule
    hdr = mk_mem(0, 0, 64'h4700, 3, 4'hF, 4'hF, new_tag());
    send(hdr, 0, 0);
    expect_case("3-DW register read", 1, ST_CA, 1, E_CA, hdr, 0);
    payload = '{32'h1, 32'h2, 32'h3};
    hdr = mk_mem(1, 0, 64'h4700, 3, 4'hF, 4'hF, 0);
    send(hdr, 1, 0);
    expect_case("3-DW register write", 0, ST_UR, 1, E_CA, hdr, 0);
    payload = '{32'h1};
    hdr = mk_mem(1, 0, 64'h1000, 1, 4'hF, 4'h0, 0);
    send(hdr, 1, 7);
    expect_case("window write", 0, ST_UR, 1, E_CA, hdr, 7);
    hdr = mk_mem(0, 0, 64'h1000, 17, 4'hF, 4'hF, new_tag());
    send(hdr, 0, 7);
    expect_case("17-DW window read", 1, ST_CA, 1, E_CA, hdr, 7);
    hdr = mk_mem(0, 0, 64'h2000, 2, 4'hF, 4'h7, new_tag());
    send(hdr, 0, 8);
    expect_case("MSI-X QW read, partial BE", 1, ST_CA, 1, E_CA, hdr, 8);
    hdr = mk_mem(0, 0, 64'h3000, 4, 4'hF, 4'hF, new_tag());
    send(hdr, 0, 0);
    expect_case("PBA 4-DW read", 1, ST_CA, 1, E_CA, hdr, 0);
  endtask

  task automatic test_window();
    logic [127:0] hdr;
    int bc, la;
    int lens[4] = '{1, 2, 16, 5};
    logic [63:0] addrs[4] = '{64'h1000, 64'h1FF8, 64'h1100, 64'h1ABC};
    foreach (lens[i]) begin
      logic [3:0] lbe;
      lbe = (lens[i] == 1) ? 4'h0 : 4'h7;
      hdr = mk_mem(0, 0, addrs[i], lens[i], (lens[i] == 1) ? 4'h6 : 4'hE, lbe, new_tag());
      if (lens[i] == 2 && addrs[i] == 64'h1FF8)
        hdr = mk_mem(0, 0, addrs[i], 2, 4'hF, 4'hF, new_tag());
      send(hdr, 0, 3);
      settle();
      ref_bc_la(addrs[i], lens[i], hdr[35:32], hdr[39:36], bc, la);
      check(hrt_q.size() == 1, $sformatf("window read %0d: tracker requests %0d", i, hrt_q.size()));
      if (hrt_q.size() == 1) begin
        check(
            hrt_q[0].func == 3 && hrt_q[0].len == 5'(lens[i]) && hrt_q[0].rid == 16'hBEEF
              && hrt_q[0].tag == {hdr[23], hdr[19], hdr[47:40]},
            $sformatf("window read %0d fields", i));
        check(hrt_q[0].bc == bc && hrt_q[0].la == la, $sformatf(
              "window read %0d: bc %0d la %h, expected %0d %h", i, hrt_q[0].bc, hrt_q[0].la, bc, la
              ));
        check(hrt_q[0].arrival == last_arrival, $sformatf(
              "window read %0d: arrival %0d, expected %0d", i, hrt_q[0].arrival, last_arrival));
      end
      check(cpl_q.size() == 0 && err_q.size() == 0, "window read: no completion or error here");
      hrt_q.delete();
    end
  endtask

  task automatic test_atc();
    logic [127:0] hdr;
    payload = '{32'hA1, 32'hA2};
    hdr = mk_raw(3'b010, 5'b01010, 2, {16'h0000, 4'h0, 12'h8}, {16'hBEEF, 8'h05, 8'h00}, 0);
    send(hdr, 1, 4);
    hdr = mk_raw(3'b011, 5'b10010, 2, {16'h0100, 8'h00, 8'h01}, {16'h0004, 16'h0}, 32'h0);
    send(hdr, 1, 4);
    hdr = mk_raw(3'b000, 5'b01010, 0, {16'h0000, 16'h2004}, {16'hBEEF, 8'h06, 8'h00}, 0);
    send(hdr, 0, 0);
    settle();
    check(atc_q.size() == 5, $sformatf("translation TLPs: %0d beats, expected 5", atc_q.size()));
    if (atc_q.size() == 5) begin
      check(atc_q[0][28:24] == 5'b01010 && atc_q[1][31:0] == 32'hA1 && atc_q[1][63:32] == 32'hA2,
            "CplD passed whole");
      check(atc_q[2][28:24] == 5'b10010 && atc_q[3][31:0] == 32'hA1, "invalidate passed whole");
      check(atc_q[4][31:29] == 3'b000, "Cpl passed in order");
    end
    check(err_q.size() == 0 && cpl_q.size() == 0, "translation TLPs: no error, no completion");
    atc_q.delete();

    hdr = mk_raw(3'b010, 5'b01010, 2, {16'h0000, 4'h0, 12'h8}, {16'hBEEF, 8'h07, 8'h00}, 0);
    hdr[14] = 1'b1;
    send(hdr, 1, 4);
    settle();
    check(atc_q.size() == 0, "poisoned CplD never reaches the cache");
    expect_case("poisoned CplD", 0, ST_UR, 1, E_POISON, hdr, 4);
    hdr = mk_raw(3'b011, 5'b10010, 2, {16'h0100, 8'h00, 8'h01}, {16'h0004, 16'h0}, 32'h0);
    send(hdr, 2, 4);
    settle();
    check(atc_q.size() == 0, "dropped translation TLPs never reach the cache");
    expect_case("invalidate with extra beat", 0, ST_UR, 1, E_MALF, hdr, 4);
  endtask

  // PREFIXED TLPS
  // Every prefixed TLP is reported as an unsupported request with its header
  // beat. A non-posted one gets one Cpl UR and anything else is dropped.
  task automatic expect_prefixed(string name, logic [127:0] hdr, logic [5:0] func, bit np,
                                 int bc = 4, int la = 0);
    settle();
    if (np && cpl_q.size() == 1)
      check(cpl_q[0].desc[59:48] == bc && cpl_q[0].desc[47:41] == la && cpl_q[0].desc[64:60] == 0,
            $sformatf("%s: bc %0d la %h len %0d, expected %0d %0h 0", name, cpl_q[0].desc[59:48],
                      cpl_q[0].desc[47:41], cpl_q[0].desc[64:60], bc, la));
    check(atc_q.size() == 0, $sformatf("%s: %0d beats reached the cache", name, atc_q.size()));
    expect_case(name, np ? 1 : 0, ST_UR, 1, E_UR, hdr, func);
  endtask

  task automatic prefixed_read(string name, logic [5:0] func, bit four, logic [63:0] addr, int len,
                               logic [3:0] fbe, logic [3:0] lbe, int prefixes);
    logic [127:0] hdr;
    int bc, la;
    int accesses_before;
    hdr = mk_mem(0, four, addr, len, fbe, lbe, new_tag());
    ref_bc_la(addr, len, fbe, lbe, bc, la);
    accesses_before = bus_accesses;
    send(hdr, 0, func, prefixes);
    expect_prefixed(name, hdr, func, 1, bc, la);
    check(bus_accesses == accesses_before, $sformatf("%s: register bus accessed", name));
  endtask

  task automatic test_prefix();
    logic [127:0] hdr;
    int writes_before;
    int bc, la;
    logic [  2:0] status;
    logic [ 63:0] data;
    logic [ 63:0] pool_before;
    logic [ 63:0] hrt_before;
    logic [127:0] desc;

    // reads answered with Cpl UR from the header beat
    prefixed_read("prefixed register read, 1 prefix", 3, 0, 64'h0004, 1, 4'hF, 4'h0, 1);
    prefixed_read("prefixed register read, 4 prefixes, 4-DW", 0, 1, 64'h0000_0002_0000_4704, 1,
                  4'b0110, 4'h0, 4);
    prefixed_read("prefixed 2-DW register read, 2 prefixes", 3, 0, 64'h0010, 2, 4'hF, 4'hF, 2);
    prefixed_read("prefixed window read, 1 prefix, 4-DW", 3, 1, 64'h0000_0001_0000_1100, 16,
                  4'hE, 4'h7, 1);
    prefixed_read("prefixed window read, 4 prefixes", 7, 0, 64'h1ABC, 5, 4'hC, 4'h1, 4);
    prefixed_read("prefixed window read of 1 DW, 3 prefixes", 0, 0, 64'h1004, 1, 4'h6, 4'h0, 3);
    prefixed_read("prefixed read of a missing VF", 40, 0, 64'h0004, 1, 4'hF, 4'h0, 1);
    hdr = mk_raw(3'b000, 5'b00100, 1, {16'h0101, 8'h31, 8'h0F}, 32'h0, 0);
    send(hdr, 0, 2, 2);
    expect_prefixed("prefixed CfgRd0", hdr, 2, 1);

    // prefix checked before poisoned, after malformed
    hdr = mk_mem(0, 0, 64'h4744, 1, 4'h8, 4'h0, new_tag());
    hdr[14] = 1'b1;
    ref_bc_la(64'h4744, 1, 4'h8, 4'h0, bc, la);
    send(hdr, 0, 0, 1);
    expect_prefixed("prefixed poisoned MRd", hdr, 0, 1, bc, la);
    hdr = mk_mem(0, 0, 64'h0FFC, 2, 4'hF, 4'hF, new_tag());
    send(hdr, 0, 0, 2);
    expect_case("prefixed MRd across 4 KiB", 1, ST_UR, 1, E_MALF, hdr, 0);
    payload = '{32'h1, 32'h2, 32'h3, 32'h4, 32'h5};
    hdr = mk_mem(1, 0, 64'h4700, 5, 4'hF, 4'hF, 0);
    send(hdr, 1, 0, 1);
    expect_case("prefixed MWr short of data", 0, ST_UR, 1, E_MALF, hdr, 0);

    // writes dropped with no side effect
    reg_read(0, 16'h4704, 1, 4'hF, 4'h0, status, pool_before, desc);
    reg_read(0, 16'h4808, 2, 4'hF, 4'hF, status, hrt_before, desc);
    writes_before = bus_writes;
    payload = '{32'h7777_0001};
    hdr = mk_mem(1, 0, 64'h4704, 1, 4'hF, 4'h0, 0);
    send(hdr, 1, 0, 1);
    expect_prefixed("prefixed MWr", hdr, 0, 0);
    payload = '{32'h7777_0002, 32'h7777_0003};
    hdr = mk_mem(1, 1, 64'h0000_0003_0000_4808, 2, 4'hF, 4'hF, 0);
    send(hdr, 1, 0, 4);
    expect_prefixed("prefixed 2-DW MWr, 4-DW header", hdr, 0, 0);
    check(bus_writes == writes_before, "prefixed writes reached the register bus");
    read_expect(0, 16'h4704, 1, pool_before, "POOL_CFG 1 untouched by a prefixed write");
    read_expect(0, 16'h4808, 2, hrt_before, "HRT_CFG 2 and 3 untouched by a prefixed write");

    // translation TLPs dropped before the cache
    payload = '{32'hA1, 32'hA2};
    hdr = mk_raw(3'b010, 5'b01010, 2, {16'h0000, 4'h0, 12'h8}, {16'hBEEF, 8'h05, 8'h00}, 0);
    send(hdr, 1, 4, 1);
    expect_prefixed("prefixed CplD", hdr, 4, 0);
    hdr = mk_raw(3'b000, 5'b01010, 0, {16'h0000, 16'h2004}, {16'hBEEF, 8'h06, 8'h00}, 0);
    send(hdr, 0, 4, 3);
    expect_prefixed("prefixed Cpl", hdr, 4, 0);
    hdr = mk_raw(3'b011, 5'b10010, 2, {16'h0100, 8'h00, 8'h01}, {16'h0004, 16'h0}, 32'h0);
    send(hdr, 1, 4, 2);
    expect_prefixed("prefixed invalidate", hdr, 4, 0);

    // 32 DW is the longest translation completion, also behind a prefix
    payload.delete();
    for (int i = 0; i < 33; i++) payload.push_back(32'(i));
    hdr = mk_raw(3'b010, 5'b01010, 32, {16'h0000, 4'h0, 12'd128}, {16'hBEEF, 8'h09, 8'h00}, 0);
    send(hdr, 8, 4);
    settle();
    check(atc_q.size() == 9, $sformatf("32-DW CplD: %0d beats reached the cache", atc_q.size()));
    expect_case("32-DW CplD", 0, ST_UR, 0, E_UR, hdr, 4);
    hdr = mk_raw(3'b010, 5'b01010, 33, {16'h0000, 4'h0, 12'd132}, {16'hBEEF, 8'h0A, 8'h00}, 0);
    send(hdr, 9, 4);
    settle();
    check(atc_q.size() == 0, "33-DW CplD reached the cache");
    expect_case("33-DW CplD", 0, ST_UR, 1, E_MALF, hdr, 4);
    send(hdr, 9, 4, 1);
    settle();
    check(atc_q.size() == 0, "prefixed 33-DW CplD reached the cache");
    expect_case("prefixed 33-DW CplD", 0, ST_UR, 1, E_MALF, hdr, 4);
  endtask

  // MIXED STREAM
  // Prefixed TLPs back to back with normal ones while TX, the tracker and the
  // cache stall at random. The answer of each TLP is queued as it is sent.
  typedef struct {
    logic [2:0]  status;
    logic [15:0] rid;
    logic [9:0]  tag;
    logic [5:0]  func;
    int          len;
    int          bc;
    int          la;
    logic [31:0] data;
  } cpl_exp_t;

  cpl_exp_t     exp_cpl    [$];
  err_t         exp_err    [$];
  hrt_t         exp_hrt    [$];
  logic [127:0] exp_atc    [$];
  bit           stall_on;

  task automatic stall_loop();
    int atc_low;
    atc_low = 0;
    while (stall_on) begin
      @(posedge clk);
      txa_rxd_ready <= $urandom_range(99) < 50;
      hrt_rxd_ready <= $urandom_range(99) < 60;
      // The cache may hold rx_ready low through its queue, so its stalls stay
      // short to keep the 8-cycle RX bound.
      atc_low = (atc_low < 2 && $urandom_range(99) < 40) ? atc_low + 1 : 0;
      atc_rxd_ready <= atc_low == 0;
    end
    txa_rxd_ready <= 1'b1;
    hrt_rxd_ready <= 1'b1;
    atc_rxd_ready <= 1'b1;
  endtask

  function automatic void expect_err(logic [2:0] etype, logic [5:0] func, logic [127:0] hdr);
    exp_err.push_back('{func, etype, 1'b1, 1'b0, hdr});
  endfunction

  function automatic void expect_cpl(logic [127:0] hdr, logic [5:0] func, logic [2:0] status,
                                     int len, logic [31:0] data);
    logic [63:0] addr;
    int bc, la;
    addr = hdr[29] ? {hdr[95:64], hdr[127:96]} : {32'h0, hdr[95:64]};
    ref_bc_la(addr, hdr[9:0], hdr[35:32], hdr[39:36], bc, la);
    exp_cpl.push_back('{status, hdr[63:48], {hdr[23], hdr[19], hdr[47:40]}, func, len, bc, la,
                        data});
  endfunction

  task automatic stream_item(int kind, bit prefixed, inout int writes);
    logic [127:0] hdr;
    logic [  5:0] func;
    int           prefixes;
    int           len;
    logic [ 63:0] addr;
    func     = 6'($urandom_range(8, 1));
    prefixes = prefixed ? $urandom_range(4, 1) : 0;
    case (kind)
      0, 1: begin
        // register read or an unmapped one
        addr = (kind == 0) ? 64'h0004 : 64'h0040;
        hdr  = mk_mem(0, $urandom_range(1), addr, 1, 4'hF, 4'h0, new_tag());
        if (prefixed) begin
          expect_cpl(hdr, func, ST_UR, 0, 0);
          expect_err(E_UR, func, hdr);
        end else if (kind == 0) begin
          expect_cpl(hdr, func, ST_SC, 1, 32'h100 + func);
        end else begin
          expect_cpl(hdr, func, ST_UR, 0, 0);
          expect_err(E_UR, func, hdr);
        end
      end
      2: begin
        // window read
        len  = $urandom_range(16, 2);
        addr = 64'h1000 + 64'($urandom_range(255)) * 4;
        if (addr[11:0] + len * 4 > 4096) addr = 64'h1000;
        hdr = mk_mem(0, $urandom_range(1), addr, len, 4'hF, 4'hF, new_tag());
        if (prefixed) begin
          expect_cpl(hdr, func, ST_UR, 0, 0);
          expect_err(E_UR, func, hdr);
        end else begin
          int bc, la;
          ref_bc_la(addr, len, 4'hF, 4'hF, bc, la);
          exp_hrt.push_back('{func, 16'hBEEF, {hdr[23], hdr[19], hdr[47:40]}, 5'(len), 7'(la),
                              12'(bc), 12'h0});
        end
      end
      3: begin
        // register write
        func = 0;
        payload = '{$urandom()};
        hdr = mk_mem(1, 0, 64'h4780, 1, 4'hF, 4'h0, 0);
        if (prefixed) expect_err(E_UR, func, hdr);
        else writes++;
      end
      default: begin
        // translation completion or invalidate request
        payload = '{$urandom(), $urandom()};
        if ($urandom_range(1))
          hdr = mk_raw(3'b010, 5'b01010, 2, {16'h0000, 4'h0, 12'h8}, {16'hBEEF, 8'h05, 8'h00}, 0);
        else hdr = mk_raw(3'b011, 5'b10010, 2, {16'h0100, 8'h00, 8'h01}, {16'h0004, 16'h0}, 0);
        if (prefixed) expect_err(E_UR, func, hdr);
        else begin
          exp_atc.push_back(hdr);
          exp_atc.push_back({64'h0, payload[1], payload[0]});
        end
      end
    endcase
    if (kind <= 2) begin
      while (!rx_np_ok) @(negedge clk);
    end
    send(hdr, hdr[30] ? 1 : 0, func, prefixes);
  endtask

  task automatic test_prefix_stream(int rounds, int items);
    int writes;
    int writes_before;
    int prefixed_sent;
    for (int round = 0; round < rounds; round++) begin
      exp_cpl.delete();
      exp_err.delete();
      exp_hrt.delete();
      exp_atc.delete();
      writes = 0;
      writes_before = bus_writes;
      stall_on = 1;
      fork
        stall_loop();
      join_none
      for (int i = 0; i < items; i++) begin
        bit prefixed = $urandom_range(99) < 40;
        prefixed_sent += prefixed;
        stream_item($urandom_range(4), prefixed, writes);
      end
      stall_on = 0;
      settle(100);

      check(cpl_q.size() == exp_cpl.size(), $sformatf(
            "stream %0d: %0d completions, expected %0d", round, cpl_q.size(), exp_cpl.size()));
      for (int i = 0; i < cpl_q.size() && i < exp_cpl.size(); i++) begin
        cpl_exp_t x;
        logic [127:0] d;
        x = exp_cpl[i];
        d = cpl_q[i].desc;
        check(d[40:38] == x.status && d[21:6] == x.rid && d[31:22] == x.tag && d[5:0] == x.func
                && d[64:60] == x.len && d[59:48] == x.bc && d[47:41] == x.la
                && (x.len == 0 || cpl_q[i].payload[31:0] == x.data),
              $sformatf("stream %0d completion %0d: desc %h payload %h, expected tag %0d status %b",
                        round, i, d, cpl_q[i].payload, x.tag, x.status));
      end
      check(err_q.size() == exp_err.size(), $sformatf(
            "stream %0d: %0d error records, expected %0d", round, err_q.size(), exp_err.size()));
      for (int i = 0; i < err_q.size() && i < exp_err.size(); i++) begin
        check(err_q[i].etype == exp_err[i].etype && err_q[i].func == exp_err[i].func
                && err_q[i].hdr_valid && !err_q[i].overflow && err_q[i].hdr == exp_err[i].hdr,
              $sformatf("stream %0d error record %0d", round, i));
      end
      check(hrt_q.size() == exp_hrt.size(), $sformatf(
            "stream %0d: %0d tracker requests, expected %0d", round, hrt_q.size(), exp_hrt.size()));
      for (int i = 0; i < hrt_q.size() && i < exp_hrt.size(); i++) begin
        check(hrt_q[i].func == exp_hrt[i].func && hrt_q[i].tag == exp_hrt[i].tag
                && hrt_q[i].len == exp_hrt[i].len && hrt_q[i].bc == exp_hrt[i].bc
                && hrt_q[i].la == exp_hrt[i].la,
              $sformatf("stream %0d tracker request %0d", round, i));
      end
      check(atc_q.size() == exp_atc.size(), $sformatf(
            "stream %0d: %0d cache beats, expected %0d", round, atc_q.size(), exp_atc.size()));
      for (int i = 0; i < atc_q.size() && i < exp_atc.size(); i++)
        check(atc_q[i] == exp_atc[i], $sformatf("stream %0d cache beat %0d", round, i));
      check(bus_writes - writes_before == writes, $sformatf(
            "stream %0d: %0d register writes, expected %0d", round, bus_writes - writes_before,
            writes));
      cpl_q.delete();
      err_q.delete();
      hrt_q.delete();
      atc_q.delete();
    end
    $display("%0t: %0d prefixed TLPs in %0d mixed streams", $time, prefixed_sent, rounds);
  endtask

  // rx_np_ok with a stalled TX sink and tracker: reads keep coming while it is
  // high and two more after it falls, then posted writes must still drain.
  task automatic test_np_ok();
    int sent_np;
    int after_fall;
    int writes_before;
    logic [127:0] hdr;
    txa_rxd_ready <= 1'b0;
    hrt_rxd_ready <= 1'b0;
    sent_np = 0;
    after_fall = 0;
    while (after_fall < 2) begin
      @(negedge clk);
      if (!rx_np_ok) after_fall++;
      if (sent_np % 2 == 0) hdr = mk_mem(0, 0, 64'h0004, 1, 4'hF, 4'h0, new_tag());
      else hdr = mk_mem(0, 0, 64'h1000, 4, 4'hF, 4'hF, new_tag());
      send(hdr, 0, 2);
      sent_np++;
      check(sent_np <= 12, "rx_np_ok never fell");
      if (sent_np > 12) break;
    end
    $display("%0t: %0d non-posted requests taken, the last two after rx_np_ok fell", $time,
             sent_np);
    settle(10);
    check(!rx_np_ok, "rx_np_ok stays low with the queues full");
    writes_before = bus_writes;
    for (int i = 0; i < 20; i++) begin
      payload = '{32'(i)};
      reg_write(0, 16'h4880 - 4, 1, 64'(i), 4'hF, 4'h0);
    end
    settle(10);
    check(bus_writes - writes_before == 20, "posted writes drain while non-posted are blocked");
    np_release(sent_np);
  endtask

  task automatic np_release(int sent_np);
    txa_rxd_ready <= 1'b1;
    hrt_rxd_ready <= 1'b1;
    settle(60);
    check(cpl_q.size() + hrt_q.size() == sent_np, $sformatf(
          "every blocked read answered: %0d + %0d of %0d", cpl_q.size(), hrt_q.size(), sent_np));
    check(rx_np_ok, "rx_np_ok back once the queues drain");
    foreach (cpl_q[i])
      check(cpl_q[i].desc[40:38] == ST_SC && cpl_q[i].payload[31:0] == 32'h102,
            "blocked register read data");
    cpl_q.delete();
    hrt_q.delete();
    err_q.delete();
  endtask

  task automatic wait_done(int f, int limit, output int cycles);
    cycles = 0;
    while (!flr_done[f] && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
  endtask

  task automatic test_flr();
    logic [127:0] hdr;
    int cycles;
    logic [2:0] status;
    logic [63:0] data;
    logic [127:0] desc;

    // VF FLR with the tracker holding it back
    hrt_hold[3] <= 1'b1;
    flr_req[3]  <= 1'b1;
    settle(4);
    check(ctl_flr_busy[3] && !ctl_func_ok[3], "VF 3 busy and not ok in FLR");
    check(ctl_flr_busy[32:4] == 0 && ctl_flr_busy[2:0] == 0, "only VF 3 in FLR");
    hdr = mk_mem(0, 0, 64'h0004, 1, 4'hF, 4'h0, new_tag());
    send(hdr, 0, 3);
    expect_case("MRd to VF 3 in FLR", 1, ST_UR, 1, E_UR, hdr, 3, 1);
    hdr = mk_mem(0, 0, 64'h1040, 16, 4'hF, 4'hF, new_tag());
    send(hdr, 0, 3);
    expect_case("window read of VF 3 in FLR", 1, ST_UR, 1, E_UR, hdr, 3, 1);
    hdr = mk_mem(0, 0, 64'h0004, 1, 4'hF, 4'h0, new_tag());
    hdr[14] = 1'b1;
    send(hdr, 0, 3);
    expect_case("poisoned MRd to VF 3 in FLR", 1, ST_UR, 1, E_POISON, hdr, 3, 1);
    hdr = mk_mem(0, 0, 64'h0004, 1, 4'hF, 4'h0, new_tag());
    send(hdr, 0, 4);
    expect_case("MRd to VF 4 beside the FLR", 1, ST_SC, 0, E_UR, hdr, 4);
    settle(100);
    check(!flr_done[3], "flr_done waits for the tracker");
    hrt_hold[3] <= 1'b0;
    wait_done(3, 4000, cycles);
    check(flr_done[3], "VF 3 flr_done");
    check(!ctl_flr_busy[3], "busy drops with done");
    flr_req[3] <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    check(!flr_done[3], "flr_done falls the cycle after flr_req");
    settle(4);
    check(ctl_func_ok[3], "VF 3 ok after FLR");

    // PF FLR resets every VF and waits for them
    hrt_hold[20] <= 1'b1;
    flr_req[0]   <= 1'b1;
    settle(4);
    check(&ctl_flr_busy, "PF FLR puts every VF in FLR");
    check(ctl_func_ok == 0, "no function ok during PF FLR");
    hdr = mk_mem(0, 0, 64'h0004, 1, 4'hF, 4'h0, new_tag());
    send(hdr, 0, 0);
    expect_case("MRd to the PF in FLR", 1, ST_UR, 1, E_UR, hdr, 0, 1);
    hdr = mk_mem(0, 0, 64'h0004, 1, 4'hF, 4'h0, new_tag());
    send(hdr, 0, 20);
    expect_case("MRd to VF 20 in the PF FLR", 1, ST_UR, 1, E_UR, hdr, 20, 1);
    settle(200);
    check(!flr_done[0], "PF flr_done waits for VF 20");
    check(ctl_flr_busy[20] && ctl_flr_busy[19:1] == 0, "other VFs finished");
    hrt_hold[20] <= 1'b0;
    wait_done(0, 4000, cycles);
    check(flr_done[0], "PF flr_done after the VFs");
    check(ctl_flr_busy == 0, "no VF busy at PF done");
    check(flr_done[32:1] == 0, "no VF flr_done for an internal reset");
    flr_req[0] <= 1'b0;
    settle(4);
    check(ctl_func_ok[32:0] == {33{1'b1}}, "all functions ok after PF FLR");

    // VF Enable falling resets every VF; GLB_VF shows it
    hrt_hold[9] <= 1'b1;
    vf_enable   <= 1'b0;
    settle(4);
    check(ctl_flr_busy[32:1] == {32{1'b1}} && !ctl_flr_busy[0], "VF Enable fall resets VFs");
    reg_read(0, 16'h400C, 1, 4'hF, 4'h0, status, data, desc);
    check(status == ST_SC && data[31:0] == 32'h0000_0220, $sformatf("GLB_VF %h", data[31:0]));
    vf_enable <= 1'b1;
    settle(4);
    check(!ctl_func_ok[9], "VF 9 stays UR until its reset ends");
    hdr = mk_mem(0, 0, 64'h0000, 1, 4'hF, 4'h0, new_tag());
    send(hdr, 0, 9);
    expect_case("MRd to VF 9 after VF Enable", 1, ST_UR, 1, E_UR, hdr, 9, 1);
    hrt_hold[9] <= 1'b0;
    settle(100);
    check(ctl_func_ok == {33{1'b1}}, "all ok after the VF resets");
    reg_read(0, 16'h400C, 1, 4'hF, 4'h0, status, data, desc);
    check(data[31:0] == 32'h0000_0120, $sformatf("GLB_VF %h after reset", data[31:0]));
  endtask

  // Error queue full with err_ready low: the first four records keep their
  // headers and every other error comes back as one overflow record per
  // function and type, lowest function first.
  task automatic test_errq();
    logic [127:0] hdrs[4];
    logic [2:0] status;
    logic [63:0] data;
    logic [127:0] desc;
    int exp_ovf[$];
    int sent_before;

    reg_read(0, 16'h4004, 1, 4'hF, 4'h0, status, data, desc);
    sent_before = data[31:0];
    err_ready <= 1'b0;
    for (int i = 0; i < 4; i++) begin
      hdrs[i] = mk_mem(0, 0, 64'h0040, 1, 4'hF, 4'h0, new_tag());
      send(hdrs[i], 0, 6'(10 + i));
    end
    settle();
    // unmapped reads of VF 12 and 5, a CA of VF 5, two of VF 30, a KAT failure
    // and a DED of VF 5 in the same cycle as an RX error
    begin
      logic [127:0] hdr;
      hdr = mk_mem(0, 0, 64'h0040, 1, 4'hF, 4'h0, new_tag());
      send(hdr, 0, 12);
      send(hdr, 0, 5);
      hdr = mk_mem(0, 0, 64'h0000, 3, 4'hF, 4'hF, new_tag());
      send(hdr, 0, 5);
      send(hdr, 0, 30);
      send(hdr, 0, 30);
      hdr = mk_mem(0, 0, 64'h0040, 1, 4'hF, 4'h0, new_tag());
      fork
        send(hdr, 0, 1);
        begin
          wait (rxd_ctl_err_valid);
          @(negedge clk);
          pool_ctl_ded_valid = 1'b1;
          pool_ctl_ded_func  = 6'd5;
          cnd_ctl_kat_fail   = 1'b1;
          @(negedge clk);
          pool_ctl_ded_valid = 1'b0;
          cnd_ctl_kat_fail   = 1'b0;
        end
      join
    end
    settle(40);
    check(err_q.size() == 0, "nothing sent while err_ready is low");
    // function, type of each overflow record in the order expected
    exp_ovf = '{0 * 8 + 6, 1 * 8 + 0, 5 * 8 + 0, 5 * 8 + 1, 5 * 8 + 5, 12 * 8 + 0, 30 * 8 + 1};
    err_ready <= 1'b1;
    settle(40);
    check(err_q.size() == 4 + exp_ovf.size(), $sformatf(
          "records after release: %0d, expected %0d", err_q.size(), 4 + exp_ovf.size()));
    for (int i = 0; i < 4 && i < err_q.size(); i++) begin
      check(
          err_q[i].hdr_valid && !err_q[i].overflow && err_q[i].hdr == hdrs[i]
            && err_q[i].func == 10 + i && err_q[i].etype == E_UR,
          $sformatf("queued record %0d", i));
    end
    for (int i = 0; i < exp_ovf.size() && 4 + i < err_q.size(); i++) begin
      err_t r;
      r = err_q[4+i];
      check(r.overflow && !r.hdr_valid && r.func == exp_ovf[i] / 8 && r.etype == exp_ovf[i] % 8,
            $sformatf(
            "overflow record %0d: func %0d type %0d ovf %b, expected func %0d type %0d",
            i,
            r.func,
            r.etype,
            r.overflow,
            exp_ovf[i] / 8,
            exp_ovf[i] % 8
            ));
    end
    err_q.delete();
    cpl_q.delete();
    reg_read(0, 16'h4004, 1, 4'hF, 4'h0, status, data, desc);
    check(data[31:0] - sent_before == 4 + exp_ovf.size(), "GLB_ERR_SENT counts every record");
    reg_read(0, 16'h4008, 1, 4'hF, 4'h0, status, data, desc);
    check(data[31:0] == exp_ovf.size(), $sformatf("GLB_ERR_OVF %0d", data[31:0]));

    // internal errors with room in the queue: no header, no overflow flag
    pool_ctl_ded_valid <= 1'b1;
    pool_ctl_ded_func  <= 6'd7;
    cnd_ctl_kat_fail   <= 1'b1;
    @(posedge clk);
    pool_ctl_ded_valid <= 1'b0;
    cnd_ctl_kat_fail   <= 1'b0;
    settle(10);
    check(err_q.size() == 2, "two internal records");
    if (err_q.size() == 2) begin
      check(
          err_q[0].func == 7 && err_q[0].etype == E_CORR && !err_q[0].hdr_valid
            && !err_q[0].overflow,
          "DED record");
      check(
          err_q[1].func == 0 && err_q[1].etype == E_UNCORR && !err_q[1].hdr_valid
            && !err_q[1].overflow,
          "KAT record");
    end
    err_q.delete();
  endtask

  // rst_n alone in mid-traffic, then an access in the first cycle after it
  task automatic test_reset();
    logic [127:0] hdr;
    txa_rxd_ready <= 1'b0;
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          hdr = mk_mem(0, 0, 64'h4700, 2, 4'hF, 4'hF, new_tag());
          send(hdr, 0, 0);
        end
      end
      begin
        repeat (5) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    rx_valid <= 1'b0;
    @(posedge clk);
    check(!rx_ready && !rx_np_ok && !err_valid && flr_done == 0 && !rxd_txa_valid,
          "ports idle in reset");
    repeat (3) @(posedge clk);
    check(!rx_ready && !rx_np_ok && !err_valid && !rxd_hrt_valid && !rxd_atc_valid,
          "ports still idle in reset");
    cpl_q.delete();
    err_q.delete();
    hrt_q.delete();
    txa_rxd_ready <= 1'b1;
    rst_n <= 1'b1;
    hdr = mk_mem(0, 0, 64'h4000, 1, 4'hF, 4'h0, new_tag());
    send(hdr, 0, 0);
    settle();
    check(cpl_q.size() == 1 && cpl_q[0].payload[31:0] == 32'h434D_4550,
          "read in the first cycle after reset");
    cpl_q.delete();
    read_expect(0, 16'h4704, 1, 64'h4008, "POOL_CFG back at its reset value");
    read_expect(0, 16'h4004, 1, 64'h0, "GLB_ERR_SENT cleared by reset");
  endtask

  // MAIN
  initial begin
    rx_valid           = 1'b0;
    rx_sop             = 1'b0;
    rx_eop             = 1'b0;
    rx_data            = '0;
    rx_func            = '0;
    hrt_rxd_ready      = 1'b1;
    txa_rxd_ready      = 1'b1;
    atc_rxd_ready      = 1'b1;
    err_ready          = 1'b1;
    flr_req            = '0;
    vf_enable          = 1'b0;
    num_vfs            = 6'd0;
    pf_rid             = 16'h0100;
    first_vf_offset    = 16'h0001;
    vf_stride          = 16'h0001;
    hrt_hold           = '0;
    pool_ctl_ded_valid = 1'b0;
    pool_ctl_ded_func  = '0;
    cnd_ctl_kat_fail   = 1'b0;
    bus_writes         = 0;
    bus_accesses       = 0;
    tag_next           = 0;
    checks             = 0;
    errors             = 0;
    cycle              = 0;

    repeat (5) @(posedge clk);
    check(!rx_ready && !rx_np_ok && !err_valid && flr_done == 0, "ports idle in reset");
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    $display("%0t: rid", $time);
    test_rid();
    $display("%0t: registers", $time);
    test_registers();
    $display("%0t: error_table", $time);
    test_error_table();
    $display("%0t: window", $time);
    test_window();
    $display("%0t: atc", $time);
    test_atc();
    $display("%0t: prefix", $time);
    test_prefix();
    test_prefix_stream(4, 40);
    $display("%0t: np_ok", $time);
    test_np_ok();
    $display("%0t: flr", $time);
    test_flr();
    $display("%0t: errq", $time);
    test_errq();
    $display("%0t: reset", $time);
    test_reset();

    $display("tb_rxd: %0d checks, %0d errors (RIDs, registers, error table, window, translation,",
             checks, errors);
    $display("tb_rxd: prefixes, rx_np_ok, FLR, error queue, reset)");
    if (errors != 0) $fatal(1, "tb_rxd failed");
    $finish;
  end

endmodule
