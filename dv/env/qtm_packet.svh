// Fabric packet

class qtm_packet;
  bit [NodeWidth-1:0] dst;
  bit [NodeWidth-1:0] src;
  pkt_type_e ptype;
  bit sync;
  bit [3:0] rsvd;
  bit [IncWidth-1:0] inc;
  bit [SeqWidth-1:0] seq;
  bit [TagWidth-1:0] tag;
  bit [LenWidth-1:0] len;
  bit [FabAddrWidth-1:0] addr;
  byte unsigned payload[$];
  bit [31:0] crc;
  bit crc_ok;
  int port;
  longint first_cycle;
  bit recorded;

  // Last beat of the first copy that reached the hub, and the copies that did
  longint arrived = -1;
  int arrivals;

  // Payload bytes that a type carries on the wire
  static function int wire_payload(pkt_type_e ptype, int len, bit [FabAddrWidth-1:0] addr);
    if (ptype == PKT_READ_REQ || ptype == PKT_ACK) return 0;
    if (ptype == PKT_READ_RSP && addr[RspErrBit]) return 0;
    return len;
  endfunction

  function void header_bytes(ref byte unsigned bytes[$]);
    bit [15:0] len_tag;
    len_tag = {len, tag};
    bytes.push_back(dst);
    bytes.push_back(src);
    bytes.push_back({rsvd, sync, 3'(ptype)});
    bytes.push_back(inc);
    bytes.push_back(seq[7:0]);
    bytes.push_back(seq[15:8]);
    bytes.push_back(len_tag[7:0]);
    bytes.push_back(len_tag[15:8]);
    for (int i = 0; i < 4; i++) bytes.push_back(addr[8*i+:8]);
  endfunction

  // Header and payload, the CRC range
  function void body_bytes(ref byte unsigned bytes[$]);
    header_bytes(bytes);
    foreach (payload[i]) bytes.push_back(payload[i]);
  endfunction

  // A fixed-size array, because Verilator passes no dynamic array to a DPI open array
  function bit [31:0] compute_crc();
    byte unsigned bytes[$];
    byte unsigned flat[HeaderBytes+MaxPayloadBytes+CrcBytes];
    body_bytes(bytes);
    foreach (bytes[i]) if (i < $size(flat)) flat[i] = bytes[i];
    return qtm_crc32(flat, bytes.size() < $size(flat) ? bytes.size() : $size(flat));
  endfunction

  function void seal();
    crc = compute_crc();
    crc_ok = 1;
  endfunction

  function void wire_bytes(ref byte unsigned bytes[$]);
    body_bytes(bytes);
    for (int i = 0; i < 4; i++) bytes.push_back(crc[8*i+:8]);
  endfunction

  // Parse wire bytes; returns an empty string or the first format fault
  function string parse(const ref byte unsigned bytes[$]);
    bit [15:0] len_tag;
    int payload_len;
    if (bytes.size() < HeaderBytes + CrcBytes) return $sformatf("packet of %0d bytes", bytes.size());
    dst = bytes[0];
    src = bytes[1];
    ptype = pkt_type_e'(bytes[2][2:0]);
    sync = bytes[2][3];
    rsvd = bytes[2][7:4];
    inc = bytes[3];
    seq = {bytes[5], bytes[4]};
    len_tag = {bytes[7], bytes[6]};
    len = len_tag[15:6];
    tag = len_tag[5:0];
    addr = {bytes[11], bytes[10], bytes[9], bytes[8]};
    payload_len = bytes.size() - HeaderBytes - CrcBytes;
    payload.delete();
    for (int i = 0; i < payload_len; i++) payload.push_back(bytes[HeaderBytes+i]);
    crc = {bytes[bytes.size()-1], bytes[bytes.size()-2], bytes[bytes.size()-3], bytes[bytes.size()-4]};
    crc_ok = (crc == compute_crc());
    if (!crc_ok) return $sformatf("CRC %08h, expected %08h", crc, compute_crc());
    if (!(ptype inside {PKT_WRITE, PKT_READ_REQ, PKT_READ_RSP, PKT_INTERRUPT, PKT_ACK}))
      return $sformatf("type %0d", ptype);
    if (rsvd != 0) return "reserved bits set";
    if (payload_len != wire_payload(ptype, len, addr))
      return $sformatf("%0d payload bytes for %s length %0d", payload_len, ptype.name(), len);
    return "";
  endfunction

  function qtm_packet copy();
    qtm_packet other = new();
    other.dst = dst;
    other.src = src;
    other.ptype = ptype;
    other.sync = sync;
    other.rsvd = rsvd;
    other.inc = inc;
    other.seq = seq;
    other.tag = tag;
    other.len = len;
    other.addr = addr;
    other.payload = payload;
    other.crc = crc;
    other.crc_ok = crc_ok;
    other.port = port;
    other.first_cycle = first_cycle;
    return other;
  endfunction

  // Same operation: everything but tag, port and timing
  function bit same_content(qtm_packet other);
    return dst == other.dst && src == other.src && ptype == other.ptype && sync == other.sync &&
        inc == other.inc && seq == other.seq && len == other.len && addr == other.addr &&
        payload == other.payload;
  endfunction

  function string describe();
    return $sformatf("%s %02h->%02h inc %0d seq %0d%s tag %02h len %0d addr %08h", ptype.name(), src, dst,
                     inc, seq, sync ? " sync" : "", tag, len, addr);
  endfunction
endclass

// Beats of one packet on a stream
class qtm_beats;
  bit [FabDataWidth-1:0] data[$];
  bit [FabKeepWidth-1:0] keep[$];
  int port;
  int peer = -1;
  int delay;
  qtm_packet pkt;
  string note;

  function void from_bytes(const ref byte unsigned bytes[$]);
    int beats = (bytes.size() + FabKeepWidth - 1) / FabKeepWidth;
    data.delete();
    keep.delete();
    for (int b = 0; b < beats; b++) begin
      bit [FabDataWidth-1:0] word = '0;
      bit [FabKeepWidth-1:0] mask = '0;
      for (int i = 0; i < FabKeepWidth; i++) begin
        if (b * FabKeepWidth + i < bytes.size()) begin
          word[8*i+:8] = bytes[b*FabKeepWidth+i];
          mask[i] = 1'b1;
        end
      end
      data.push_back(word);
      keep.push_back(mask);
    end
  endfunction

  // Lay bytes on beats with the given keep masks, filling the marked lanes in order; returns whether the
  // masks mark exactly as many lanes as there are bytes
  function bit from_shape(const ref byte unsigned bytes[$], input bit [FabKeepWidth-1:0] shape[$]);
    int next = 0;
    data.delete();
    keep.delete();
    foreach (shape[b]) begin
      bit [FabDataWidth-1:0] word = '0;
      for (int i = 0; i < FabKeepWidth; i++) begin
        if (!shape[b][i]) continue;
        if (next < bytes.size()) word[8*i+:8] = bytes[next];
        next++;
      end
      data.push_back(word);
      keep.push_back(shape[b]);
    end
    return next == bytes.size();
  endfunction
endclass
