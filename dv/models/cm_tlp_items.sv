// REQUEST KINDS
typedef enum int {
  REQ_MRD,
  REQ_MWR,
  REQ_IORD,
  REQ_CFGRD,
  REQ_MRDLK,
  REQ_MSG
} req_kind_e;

// Byte count of a read from its length and byte enables
function automatic int cm_byte_count(int len, bit [3:0] fbe, bit [3:0] lbe);
  int first_skip;
  int last_skip;
  if (len == 1) begin
    casez (fbe)
      4'b1??1: return 4;
      4'b01?1, 4'b1?10: return 3;
      4'b0011, 4'b0110, 4'b1100: return 2;
      default: return 1;
    endcase
  end
  first_skip = fbe[0] ? 0 : fbe[1] ? 1 : fbe[2] ? 2 : 3;
  last_skip  = lbe[3] ? 0 : lbe[2] ? 1 : lbe[1] ? 2 : 3;
  return len * 4 - first_skip - last_skip;
endfunction

function automatic bit [6:0] cm_lower_addr(bit [63:0] addr, bit [3:0] fbe);
  bit [1:0] low;
  low = fbe[0] ? 2'd0 : fbe[1] ? 2'd1 : fbe[2] ? 2'd2 : fbe[3] ? 2'd3 : 2'd0;
  return {addr[6:2], low};
endfunction

class cm_req;
  string            label;
  req_kind_e        kind;
  bit        [ 5:0] func;
  bit               four_dw;
  bit        [ 2:0] tc;
  bit        [ 2:0] attr;  // {IDO, RO, NS}
  bit               ep;
  bit        [ 9:0] len;
  bit        [15:0] rid;
  bit        [ 9:0] tag;
  bit        [ 3:0] fbe;
  bit        [ 3:0] lbe;
  bit        [ 7:0] msg_code;
  bit        [63:0] addr;
  bit        [31:0] data                                                               [$];
  int               extra_beats;  // beats beyond what Length needs, negative for fewer
  int               prefixes;  // End-End prefixes, sent in a beat of their own

  // Set by the controller model
  longint           arrival;
  int               epoch;
  bit               dropped;
  bit               done;
  bit        [ 2:0] cpl_status;
  bit        [31:0] first_dw;  // first payload DW of its completion
  bit        [31:0] header_dw;  // window reads: payload DW0

  function new(string label = "");
    this.label = label;
    len = 1;
    fbe = 4'hF;
  endfunction

  function bit [2:0] fmt();
    case (kind)
      REQ_MRD, REQ_MRDLK: return four_dw ? CM_FMT_4DW : CM_FMT_3DW;
      REQ_MWR: return four_dw ? CM_FMT_4DW_D : CM_FMT_3DW_D;
      REQ_IORD, REQ_CFGRD: return CM_FMT_3DW;
      default: return CM_FMT_4DW_D;
    endcase
  endfunction

  function bit [4:0] typ();
    case (kind)
      REQ_MRDLK: return CM_TYPE_MEM_LK;
      REQ_IORD:  return CM_TYPE_IO;
      REQ_CFGRD: return CM_TYPE_CFG0;
      REQ_MSG:   return CM_TYPE_MSG_ID;
      default:   return CM_TYPE_MEM;
    endcase
  endfunction

  function bit has_data();
    return kind == REQ_MWR || kind == REQ_MSG;
  endfunction

  function bit is_np();
    return kind == REQ_MRD || kind == REQ_IORD || kind == REQ_CFGRD || kind == REQ_MRDLK;
  endfunction

  function int data_beats();
    if (!has_data()) return 0;
    return (len + 3) / 4 + extra_beats;
  endfunction

  function bit [31:0] dw0();
    return {fmt(), typ(), tag[9], tc, tag[8], attr[2], 3'b000, ep, attr[1:0], 2'b00, len};
  endfunction

  function bit [31:0] dw1();
    if (kind == REQ_MSG) return {rid, tag[7:0], msg_code};
    return {rid, tag[7:0], lbe, fbe};
  endfunction

  // PASID first, then vendor prefixes; unused DWs stay zero
  function bit [127:0] prefix_beat();
    bit [127:0] beat = '0;
    for (int p = 0; p < prefixes && p < 4; p++)
      beat[32*p+:32] = {CM_FMT_PREFIX, (p == 0) ? 5'b10001 : 5'b11110, 4'(p), 20'(tag)};
    return beat;
  endfunction

  function bit [127:0] header();
    bit [127:0] beat;
    beat[31:0]  = dw0();
    beat[63:32] = dw1();
    if (kind == REQ_MSG) begin
      beat[95:64]  = addr[63:32];
      beat[127:96] = addr[31:0];
    end else if (four_dw) begin
      beat[95:64]  = addr[63:32];
      beat[127:96] = {addr[31:2], 2'b00};
    end else begin
      beat[95:64]  = {addr[31:2], 2'b00};
      beat[127:96] = 32'd0;
    end
    return beat;
  endfunction

  function bit [127:0] data_beat(int index);
    bit [127:0] beat;
    beat = '0;
    for (int w = 0; w < 4; w++) begin
      if (index * 4 + w < data.size()) beat[32*w+:32] = data[index*4+w];
    end
    return beat;
  endfunction

  function int byte_count();
    return cm_byte_count(len, fbe, lbe);
  endfunction

  function string describe();
    return $sformatf(
        "%s func %0d %s addr %h len %0d fbe %h lbe %h rid %h tag %0d",
        label,
        func,
        kind.name(),
        addr,
        len,
        fbe,
        lbe,
        rid,
        tag
    );
  endfunction
endclass

// A TLP seen on TX
class cm_tx_tlp;
  bit [31:0] hdr[4];
  bit [31:0] payload[$];
  longint    first_cycle;  // first beat presented
  longint    sop_cycle;  // first beat accepted

  function bit [2:0] fmt();
    return hdr[0][31:29];
  endfunction
  function bit [4:0] typ();
    return hdr[0][28:24];
  endfunction
  function int len();
    return (hdr[0][9:0] == 0) ? 1024 : hdr[0][9:0];
  endfunction
  function bit has_data();
    return fmt() [1];
  endfunction
  function bit four_dw();
    return fmt() [0];
  endfunction
  function bit is_cpl();
    return typ() == CM_TYPE_CPL && (fmt() == CM_FMT_3DW || fmt() == CM_FMT_3DW_D);
  endfunction
  function bit [9:0] tag();
    return {hdr[0][23], hdr[0][19], hdr[2][15:8]};
  endfunction
  function bit [15:0] cpl_rid();
    return hdr[2][31:16];
  endfunction
  function bit [15:0] cpl_cid();
    return hdr[1][31:16];
  endfunction
  function bit [2:0] cpl_status();
    return hdr[1][15:13];
  endfunction
  function bit [11:0] cpl_bc();
    return hdr[1][11:0];
  endfunction
  function bit [6:0] cpl_la();
    return hdr[2][6:0];
  endfunction
  function bit [2:0] tc();
    return hdr[0][22:20];
  endfunction
  function bit [2:0] attr();
    return {hdr[0][18], hdr[0][13:12]};
  endfunction
  function bit [1:0] at();
    return hdr[0][11:10];
  endfunction
  function bit is_translation_request();
    return typ() == CM_TYPE_MEM && !has_data() && at() == 2'b01;
  endfunction
  function bit is_posted();
    return has_data() && (typ() == CM_TYPE_MEM || typ()[4:3] == 2'b10);
  endfunction
endclass
