// Rows of the error table, in check order
typedef enum int {
  BAD_DATA_BEATS,
  BAD_4K_CROSS,
  BAD_BYTE_ENABLES,
  BAD_PREFIX,
  BAD_POISONED,
  BAD_TYPE,
  BAD_MESSAGE,
  BAD_NO_FUNCTION,
  BAD_UNMAPPED,
  BAD_ACCESS_RULE,
  BAD_ROWS
} bad_row_e;

class cm_guest;
  cm_ctrl_model        ctrl;
  int                  func;
  bit           [15:0] rid;
  int                  max_inflight                                       = 4;
  int                  four_dw_pct                                        = 30;
  bit                  random_be;  // reads use random legal byte enables
  int                  requests;

  function new(cm_ctrl_model ctrl, int func);
    this.ctrl = ctrl;
    this.func = func;
    rid = 16'h0800 + 16'(func * 8);
  endfunction

  function bit [63:0] address(bit [15:0] off, bit four_dw);
    bit [31:0] low = 32'hC000_0000 + 32'(func) * 32'h0001_0000 + off;
    return four_dw ? {32'h0000_0040 + 32'(func), low} : {32'd0, low};
  endfunction

  function cm_req make(req_kind_e kind, bit [15:0] off, int len, string label);
    cm_req r = new(label);
    r.kind = kind;
    r.func = func;
    r.four_dw = $urandom_range(99) < four_dw_pct;
    r.addr = address(off, r.four_dw);
    r.len = len;
    r.fbe = 4'hF;
    r.lbe = (len == 1) ? 4'h0 : 4'hF;
    if (random_be && kind == REQ_MRD) pick_byte_enables(r);
    r.tc   = $urandom_range(7);
    r.attr = $urandom_range(7);
    r.rid  = rid;
    if (kind == REQ_MWR || kind == REQ_MSG)
      for (int w = 0; w < len; w++) r.data.push_back($urandom());
    return r;
  endfunction

  function void pick_byte_enables(cm_req r);
    bit [3:0] first[4] = '{4'b1111, 4'b1110, 4'b1100, 4'b1000};
    bit [3:0] last [4] = '{4'b0001, 4'b0011, 4'b0111, 4'b1111};
    if (r.len == 1) r.fbe = $urandom_range(15);
    else begin
      r.fbe = first[$urandom_range(3)];
      r.lbe = last[$urandom_range(3)];
    end
  endfunction

  task wait_slot();
    while (ctrl.inflight(rid) >= max_inflight || !ctrl.vif.rst_n) @(posedge ctrl.vif.clk);
  endtask

  // Tags are 10 bits and never reused while a read is in flight
  task send(cm_req r);
    if (r.is_np()) begin
      wait_slot();
      do r.tag = $urandom_range(1023); while (!ctrl.tag_free(rid, r.tag));
    end else r.tag = $urandom_range(255);
    requests++;
    ctrl.enqueue(r);
  endtask

  // Sends without waiting for a slot, for use while rst_n is asserted
  function void send_now(cm_req r);
    if (r.is_np()) do r.tag = $urandom_range(1023); while (!ctrl.tag_free(rid, r.tag));
    requests++;
    ctrl.enqueue(r);
  endfunction

  task window_read(int len, output cm_req r);
    int dw = $urandom_range(1024 - len);
    r = make(REQ_MRD, CM_REGION_WINDOW + 16'(4 * dw), len, "window read");
    send(r);
  endtask

  task reg_read(bit [15:0] off, int len, output cm_req r);
    r = make(REQ_MRD, off, len, "register read");
    send(r);
  endtask

  task reg_write(bit [15:0] off, bit [31:0] data0, bit [3:0] fbe = 4'hF, int len = 1,
                 bit [31:0] data1 = 0, bit [3:0] lbe = 4'hF);
    cm_req r = make(REQ_MWR, off, len, "register write");
    r.data[0] = data0;
    r.fbe = fbe;
    if (len == 2) begin
      r.data[1] = data1;
      r.lbe = lbe;
    end
    send(r);
  endtask

  // One request breaking the given row, non-posted or posted at random
  task bad_request(bad_row_e row, int bad_func = -1);
    cm_req r;
    bit posted = $urandom_range(1);
    case (row)
      BAD_DATA_BEATS: begin
        r = make(REQ_MWR, CM_FN_LEVEL, $urandom_range(2, 1), "data beats not matching Length");
        r.lbe = r.len == 1 ? 4'h0 : 4'hF;
        r.extra_beats = (r.len == 1) ? 1 : -1;
        if (r.len == 2) begin
          r.len  = 5;
          r.data = '{1, 2, 3, 4, 5};
        end
      end
      BAD_4K_CROSS: begin
        r = make(posted ? REQ_MWR : REQ_MRD, 16'h1FF8, 4, "4 KiB crossing");
      end
      BAD_BYTE_ENABLES: begin
        r = make(posted ? REQ_MWR : REQ_MRD, CM_FN_LEVEL, $urandom_range(2, 1), "byte enables");
        if (r.len == 1) r.lbe = 4'h3;
        else if ($urandom_range(1)) r.fbe = 4'h0;
        else r.lbe = 4'h0;
      end
      BAD_PREFIX: begin
        r = make(posted ? REQ_MWR : REQ_MRD, posted ? CM_FN_LEVEL : CM_REGION_WINDOW,
                 $urandom_range(posted ? 1 : 16, 1), "TLP prefix");
        r.prefixes = $urandom_range(4, 1);
      end
      BAD_POISONED: begin
        r = make(posted ? REQ_MWR : REQ_MRD, CM_FN_LEVEL, 1, "poisoned");
        r.ep = 1;
      end
      BAD_TYPE: begin
        req_kind_e kinds[3] = '{REQ_IORD, REQ_CFGRD, REQ_MRDLK};
        r = make(kinds[$urandom_range(2)], CM_FN_ID, 1, "unsupported type");
        r.four_dw = 0;
        r.addr = address(CM_FN_ID, 0);
      end
      BAD_MESSAGE: begin
        r = make(REQ_MSG, 0, 1, "message other than an invalidate request");
        r.msg_code = 8'h50;
      end
      BAD_NO_FUNCTION: begin
        r = make(posted ? REQ_MWR : REQ_MRD, CM_FN_LEVEL, 1, "function that does not exist");
        r.func = bad_func >= 0 ? bad_func : $urandom_range(63, 33);
      end
      BAD_UNMAPPED: begin
        bit [15:0] offs[4] = '{16'h0040, 16'h0F00, 16'h2040, 16'h3010};
        bit [15:0] off = offs[$urandom_range(3)];
        if (func == 0 && $urandom_range(1)) off = $urandom_range(1) ? 16'h0100 : 16'h4010;
        r = make(posted ? REQ_MWR : REQ_MRD, off, 1, "unmapped offset");
      end
      default: begin
        int pick = $urandom_range(3);
        if (pick == 0) r = make(REQ_MRD, CM_FN_ID, 3, "register read over 2 DW");
        else if (pick == 1) r = make(REQ_MWR, 16'h1000, 1, "window write");
        else if (pick == 2)
          r = make(REQ_MRD, 16'h1000, $urandom_range(32, 17), "window read over 16 DW");
        else begin
          r = make(REQ_MRD, CM_REGION_MSIX, 2, "MSI-X read with partial byte enables");
          r.fbe = 4'h3;
        end
      end
    endcase
    send(r);
  endtask
endclass
