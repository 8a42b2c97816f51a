package cm_atc_model_pkg;

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  typedef bit [CM_PAGE_W-1:0] page_t;
  typedef bit [CM_FUNC_W+CM_PAGE_W-1:0] key_t;

  // HOST ANSWERS
  localparam int ANS_OK = 0;
  localparam int ANS_WCLEAR = 1;
  localparam int ANS_UR = 2;
  localparam int ANS_CA = 3;
  localparam int ANS_NONE = 4;  // the request times out
  localparam int ANS_LATE = 5;  // answered after the timeout

  // REQUEST STATES
  localparam int REQ_LIVE = 0;
  localparam int REQ_MAYBE_STALE = 1;
  localparam int REQ_STALE = 2;
  localparam int REQ_TIMED_OUT = 3;
  localparam int REQ_DONE = 4;

  // FAULT COUNT PER FUNCTION
  localparam int FC_NONE = 0;
  localparam int FC_ONE = 1;
  localparam int FC_UNKNOWN = 2;

  // A host block is 16 pages mapped together, so S answers stay consistent.
  localparam int BLOCK_PAGES = 16;

  function automatic key_t make_key(int func, page_t page);
    return {CM_FUNC_W'(func), page};
  endfunction

  function automatic page_t block_of(page_t page);
    return page & ~page_t'(BLOCK_PAGES - 1);
  endfunction

  // RANGE ENCODING
  // With S set, the lowest zero bit at or above bit 12 gives the size. A range
  // of 2^m pages has its low m-1 page bits set and bit m-1 clear.
  function automatic int range_log2(page_t field, bit s);
    int m = 0;
    if (!s) return 0;
    m = 1;
    while (m < CM_PAGE_W && field[m-1]) m++;
    return m;
  endfunction

  function automatic page_t range_base(page_t field, bit s);
    int m = range_log2(field, s);
    return (m == 0) ? field : (field & ~((page_t'(1) << m) - 1));
  endfunction

  function automatic page_t range_field(page_t base, int m);
    if (m == 0) return base;
    return (base & ~((page_t'(1) << m) - 1)) | ((page_t'(1) << (m - 1)) - 1);
  endfunction

  function automatic bit in_range(page_t page, page_t base, int m);
    return (page >> m) == (base >> m);
  endfunction

  // RECORDS
  class atc_req;
    int     func;
    page_t  page;
    int     slot;
    int     gen;
    longint sent;
    longint timeout_at;
    longint quarantine_end;
    int     state;
    int     answer;
    int     ats_epoch;
    int     flr_epoch;
    bit     retry;  // sent for a fault
  endclass

  class atc_xlat;
    int     func;
    page_t  page;
    page_t  addr;
    bit     untr;
    longint rx_index;
    int     version;
    int     ats_epoch;
    int     flr_epoch;
    bit     dead;
    longint dead_at;
  endclass

  class atc_write;
    longint  index;
    int      func;
    page_t   page;
    atc_xlat xlat;
    longint  numbered;
    longint  retire_at;
  endclass

  class atc_inval;
    int            func;
    int            itag;
    bit     [15:0] agent_id;
    page_t         base;
    int            log2;
    bit            remap;
    int            version;  // block version after the remap
    longint        rx_index;
    longint        accepted;  // 0 while still queued on RX
    bit            sweep;  // may have gone to the pending bits
    bit            clear_seen;
    bit            done;
  endclass

  class atc_tlp;
    bit       [127:0] beats                                            [$];
    int               func;
    bit               inval;
    bit               cpl;
    atc_req           req;  // the request a completion answers, if any
    atc_inval         inv;
    int               answer;
    page_t            addr;
    bit               untr;
    int               version;
    bit       [  7:0] tag;
    int               gap_before;
  endclass

  // HOST MAPPING
  // Each function and 16-page block has a host block and a version that
  // moves on every remap.
  class atc_host_map;
    page_t host_block[key_t];
    int    version   [key_t];
    bit    inval_busy[key_t];

    function automatic void ensure(int func, page_t page);
      key_t k = make_key(func, block_of(page));
      if (!host_block.exists(k)) begin
        host_block[k] = block_of({$urandom, $urandom});
        version[k] = 0;
        inval_busy[k] = 0;
      end
    endfunction

    function automatic page_t host_page(int func, page_t page);
      key_t k = make_key(func, block_of(page));
      ensure(func, page);
      return host_block[k] | (page & page_t'(BLOCK_PAGES - 1));
    endfunction

    function automatic int block_version(int func, page_t page);
      ensure(func, page);
      return version[make_key(func, block_of(page))];
    endfunction

    function automatic void remap(int func, page_t page);
      key_t k = make_key(func, block_of(page));
      ensure(func, page);
      host_block[k] = block_of({$urandom, $urandom});
      version[k]++;
    endfunction

    function automatic void clear();
      host_block.delete();
      version.delete();
      inval_busy.delete();
    endfunction
  endclass

  // TLP BUILDERS
  function automatic bit [127:0] cpl_header(bit [15:0] completer, bit [15:0] requester,
                                            bit [7:0] tag, int answer);
    bit [31:0] dw0 = '0;
    bit [31:0] dw1 = '0;
    bit [31:0] dw2 = '0;
    bit with_data = (answer != ANS_UR && answer != ANS_CA);
    dw0[CM_H_FMT_HI:CM_H_FMT_LO] = with_data ? CM_FMT_3DW_D : CM_FMT_3DW;
    dw0[CM_H_TYPE_HI:CM_H_TYPE_LO] = CM_TYPE_CPL;
    dw0[CM_H_LEN_HI:CM_H_LEN_LO] = with_data ? 10'd2 : 10'd0;
    dw1[CM_H_CID_HI:CM_H_CID_LO] = completer;
    dw1[CM_H_CST_HI:CM_H_CST_LO] = (answer == ANS_UR) ? CM_CPL_UR :
        (answer == ANS_CA) ? CM_CPL_CA : CM_CPL_SC;
    dw1[CM_H_BC_HI:CM_H_BC_LO] = 12'd8;
    dw2[31:16] = requester;
    dw2[15:8] = tag;
    return {32'd0, dw2, dw1, dw0};
  endfunction

  function automatic bit [127:0] xlat_data(page_t field, bit s, bit u, bit w, bit r, bit n);
    bit [63:0] addr = {field, 12'd0};
    bit [31:0] low = addr[31:0];
    low[CM_XC_R] = r;
    low[CM_XC_W] = w;
    low[CM_XC_U] = u;
    low[CM_XC_N] = n;
    low[CM_XC_S] = s;
    return {64'd0, low, addr[63:32]};
  endfunction

  function automatic bit [127:0] inval_header(bit [15:0] agent_id, bit [15:0] device_id, int itag);
    bit [31:0] dw0 = '0;
    bit [31:0] dw1 = '0;
    bit [31:0] dw2 = '0;
    dw0[CM_H_FMT_HI:CM_H_FMT_LO] = CM_FMT_4DW_D;
    dw0[CM_H_TYPE_HI:CM_H_TYPE_LO] = CM_TYPE_MSG_ID;
    dw0[CM_H_LEN_HI:CM_H_LEN_LO] = 10'd2;
    dw1[CM_H_RID_HI:CM_H_RID_LO] = agent_id;
    dw1[CM_INV_ITAG_LO+:CM_INV_ITAG_W] = CM_INV_ITAG_W'(itag);
    dw1[CM_H_MSG_HI:CM_H_MSG_LO] = CM_MSG_INV_REQ;
    dw2[31:16] = device_id;
    return {32'd0, dw2, dw1, dw0};
  endfunction

endpackage
