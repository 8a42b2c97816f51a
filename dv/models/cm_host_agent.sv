class cm_host_agent;
  int errors;

  // TX MRd with AT = translation request; return 1 when handled
  virtual function bit take_request(cm_tx_tlp t);
    return 0;
  endfunction

  // Translation completion or invalidate request to send on RX, asked for
  // whenever the RX driver is idle
  virtual function bit next_rx(output cm_req r);
    r = null;
    return 0;
  endfunction

  // Every posted TLP the host receives, in arrival order
  virtual function void on_posted(cm_tx_tlp t);
  endfunction

  // An error record no request explains; return 1 when it is the agent's
  virtual function bit take_error(int func, int err_type, bit hdr_valid, bit [127:0] hdr);
    return 0;
  endfunction

  // rst_n asserted: everything in flight is lost
  virtual function void on_reset();
  endfunction

  virtual function void final_checks();
  endfunction

  virtual function void summary();
  endfunction
endclass
