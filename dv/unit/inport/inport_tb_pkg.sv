// Reference functions of the input port testbench: flit contents, the packet CRC
// and the route legality rules, all written from the interface specification.
package inport_tb_pkg;

  localparam int FLIT_BITS = 512;
  localparam int VCS = 12;
  localparam int MAX_PKT = 9;

  // packet handling the sender applies
  typedef enum int {
    MODE_NORMAL,
    MODE_CORRUPT,
    MODE_STOMP,
    MODE_CUT,
    MODE_EARLY_TAIL,
    MODE_NOTAIL,
    MODE_LINKCUT,
    MODE_OVERFLOW
  } mode_e;

  typedef struct {
    int id;
    int vc;
    int len;
    int sent_len;
    bit [63:0] hdr;
    bit [31:0] crc;
    mode_e mode;
    int cut_after;
    bit pool;
    int inject_cycle;
    bit delivered;
    bit stomped;
    int delivered_port;
    int deliveries;
  } pkt_t;

  // event codes
  localparam int EVT_DROP_CRC = 1;
  localparam int EVT_DROP_OVERFLOW = 2;
  localparam int EVT_DROP_NOROUTE = 3;
  localparam int EVT_DROP_MISROUTE = 4;
  localparam int EVT_DROP_HOPLIMIT = 5;
  localparam int EVT_STOMP_CRC = 7;
  localparam int EVT_STOMP_ARRIVED = 8;
  localparam int EVT_STOMP_FILL = 9;
  localparam int EVT_FRAMING = 10;
  localparam int EVT_REROUTE = 12;
  localparam int EVT_CODES = 13;

  // port roles
  localparam int ROLE_DISABLED = 0;
  localparam int ROLE_TERMINAL = 1;
  localparam int ROLE_LOCAL = 2;
  localparam int ROLE_GLOBAL = 3;

  function automatic bit [31:0] mix(bit [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // header from its fields
  function automatic bit [63:0] make_hdr(int group, int router, int terminal, int cls, int len,
                                         bit [31:0] rw);
    bit [63:0] h;
    h = '0;
    h[4:0] = terminal[4:0];
    h[9:5] = router[4:0];
    h[19:10] = group[9:0];
    h[21:20] = cls[1:0];
    h[25:22] = len[3:0];
    h[63:32] = rw;
    return h;
  endfunction

  // flit idx of packet id before the CRC field is filled in
  function automatic bit [511:0] raw_flit(int id, int idx, bit [63:0] hdr);
    bit [511:0] f;
    for (int w = 0; w < 16; w++) begin
      f[w*32+:32] = mix(id * 32'h9e3779b1 + idx * 32'h85ebca77 + w * 32'hc2b2ae3d + 32'h1234);
    end
    if (idx == 0) begin
      f[63:0]  = hdr;
      f[95:64] = id;
    end else begin
      f[31:0]  = id;
      f[39:32] = idx[7:0];
    end
    return f;
  endfunction

  // CRC-32 of IEEE 802.3, one byte at a time, reflected
  function automatic bit [31:0] crc_byte(bit [31:0] c, bit [7:0] b);
    c = c ^ {24'd0, b};
    for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hedb88320) : (c >> 1);
    return c;
  endfunction

  function automatic bit [31:0] packet_crc(int id, int len, bit [63:0] hdr);
    bit [31:0] c;
    bit [511:0] f;
    int nbytes;
    c = 32'hffffffff;
    for (int i = 0; i < len; i++) begin
      f = raw_flit(id, i, hdr);
      if (i == 0) f[63:32] = '0;
      nbytes = (i == len - 1) ? 60 : 64;
      for (int b = 0; b < nbytes; b++) c = crc_byte(c, f[b*8+:8]);
    end
    return ~c;
  endfunction

  // flit as sent on the link
  function automatic bit [511:0] link_flit(pkt_t p, int idx);
    bit [511:0] f;
    f = raw_flit(p.id, idx, p.hdr);
    if (idx == p.len - 1) f[511:480] = (p.mode == MODE_CORRUPT) ? ~p.crc : p.crc;
    return f;
  endfunction

endpackage
