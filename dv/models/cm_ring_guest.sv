class cm_ring_guest;
  cm_guest guest;
  cm_host_mem host;
  int func;

  // SETTINGS
  int k = 8;
  int thresh;
  bit high;  // ring, write-back and message addresses above 4 GiB
  int gap_min = 20;  // cycles between doorbells
  int gap_max = 400;
  int return_pct = 100;  // chance that a doorbell returns all reported entries

  // STATE
  bit [63:0] base;
  bit [63:0] wb;
  longint returned;  // entries given back since the last enable
  int doorbells;
  bit running;

  function new(cm_guest guest, cm_host_mem host);
    this.guest = guest;
    this.host = host;
    func = guest.func;
  endfunction

  // Each VF has 4 MiB of ring space, so any size up to 2^14 entries stays aligned
  function bit [63:0] ring_base();
    bit [63:0] top = high ? 64'h0000_0012_0000_0000 : 64'd0;
    return top + 64'h1000_0000 + 64'(func) * 64'h0040_0000;
  endfunction

  function bit [63:0] wb_address(int slot);
    bit [63:0] top = high ? 64'h0000_0013_0000_0000 : 64'd0;
    return top + 64'h2000_0000 + 64'(func) * 64'h100 + 64'(slot) * 8;
  endfunction

  function bit [63:0] message_address(int v);
    bit [63:0] top = high ? 64'h0000_0014_0000_0000 : 64'd0;
    return top + {32'd0, host.message_page, 20'd0} + 64'(func) * 64'h100 + 64'(v) * 16;
  endfunction

  function bit [31:0] message_data(int v);
    return 32'h4D00_0000 | (32'(func) << 8) | 32'(v);
  endfunction

  task write64(bit [15:0] off, bit [63:0] value);
    if ($urandom_range(1)) guest.reg_write(off, value[31:0], 4'hF, 2, value[63:32], 4'hF);
    else begin
      guest.reg_write(off, value[31:0]);
      guest.reg_write(off + 4, value[63:32]);
    end
  endtask

  // REGISTERS
  task setup(int size_k, int threshold);
    k = size_k;
    thresh = threshold;
    base = ring_base();
    wb = wb_address(0);
    write64(CM_RING_BASE_LO, base);
    guest.reg_write(CM_RING_SIZE, 32'(size_k));
    write64(CM_RING_WB_LO, wb);
    guest.reg_write(CM_RING_THRESH, 32'(threshold));
  endtask

  task program_msix(bit mask0 = 0, bit mask1 = 0);
    bit mask[2] = '{mask0, mask1};
    for (int v = 0; v < 2; v++) begin
      bit [15:0] entry = CM_REGION_MSIX + 16'(v * CM_MSIX_ENTRY_BYTES);
      write64(entry + CM_MSIX_ADDR_LO, message_address(v));
      guest.reg_write(entry + CM_MSIX_DATA, message_data(v));
      guest.reg_write(entry + CM_MSIX_CTRL, {31'd0, mask[v]});
    end
  endtask

  task set_mask(int v, bit mask);
    guest.reg_write(CM_REGION_MSIX + 16'(v * CM_MSIX_ENTRY_BYTES) + CM_MSIX_CTRL, {31'd0, mask});
  endtask

  // The host model restarts its counts when the enable is accepted, so the
  // driver waits for that before it reads them
  task enable();
    returned = 0;
    running  = 1;
    guest.reg_write(CM_RING_CTRL, 32'h1);
    while (guest.ctrl.p_queue.size() > 0) @(posedge guest.ctrl.vif.clk);
    repeat (4) @(posedge guest.ctrl.vif.clk);
  endtask

  task disable_ring();
    running = 0;
    guest.reg_write(CM_RING_CTRL, 32'h0);
  endtask

  task doorbell(longint count);
    returned = count;
    doorbells++;
    guest.reg_write(CM_RING_CONS, 32'(count % (64'd1 << k)));
  endtask

  // DRIVER LOOP
  task run(longint stop_cycle);
    while (guest.ctrl.vif.cycle < stop_cycle && running) begin
      longint reported = host.ring[func].reported;
      repeat ($urandom_range(gap_max, gap_min)) @(posedge guest.ctrl.vif.clk);
      if (!running) break;
      reported = host.ring[func].reported;
      if (reported <= returned) continue;
      if ($urandom_range(99) < return_pct) doorbell(reported);
      else doorbell(returned + $urandom_range(reported - returned, 1));
    end
  endtask
endclass
