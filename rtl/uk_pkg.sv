// Shared parameters, flit, header, link and configuration types.
package uk_pkg;

  // SIZES
  // The port count is a package constant, set at build time by UK_NUM_PORTS, and not a
  // module parameter. The repeated units then carry no parameters, so a simulator can
  // compile each of them once (Verilator hierarchical blocks do not reuse parameterized
  // modules).
`ifndef UK_NUM_PORTS
  `define UK_NUM_PORTS 64
`endif
  localparam int unsigned NumPorts = `UK_NUM_PORTS;  // 8 .. 64
  localparam int unsigned AddrWidth = 6;  // header address fields, fixed for every build
  localparam int unsigned DataWidth = 32;
  localparam int unsigned NumVcs = 2;
  localparam int unsigned VcData = 0;
  localparam int unsigned VcAck = 1;
  localparam int unsigned DataFifoDepth = 4;
  localparam int unsigned AckFifoDepth = 2;
  localparam int unsigned CreditWidth = 3;  // holds 0..DataFifoDepth
  localparam int unsigned MaxPayloadBeats = 16;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned RamWords = NumSlots * MaxPayloadBeats;
  localparam int unsigned RamAddrWidth = 6;
  localparam int unsigned EccWidth = 7;  // SECDED over 32 data bits
  localparam int unsigned RamWidth = DataWidth + EccWidth;
  localparam int unsigned NumLabels = 8;
  localparam int unsigned StageWidth = 3;
  localparam int unsigned SeqWidth = 7;
  localparam int unsigned UniSeqWidth = 4;  // unicast go-back-N uses the low bits
  localparam int unsigned GenWidth = 2;
  localparam int unsigned StatusCodeWidth = 3;
  localparam int unsigned TimerWidth = 16;
  localparam int unsigned RetryWidth = 4;
  localparam int unsigned ThresholdWidth = 8;
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned AckCrcWidth = 6;
  localparam int unsigned ApbAddrWidth = 12;

  localparam logic [CrcWidth-1:0] CrcPoly = 32'hEDB8_8320;  // reflected IEEE 802.3
  localparam logic [CrcWidth-1:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [CrcWidth-1:0] CrcXorOut = 32'hFFFF_FFFF;

  // FLIT
  typedef struct packed {
    logic                 valid;
    logic                 vc;            // 0 data, 1 acknowledgment
    logic                 head;
    logic                 tail;
    logic                 poison;
    logic                 frame_parity;  // odd parity over vc, head, tail, poison
    logic [DataWidth-1:0] data;
    logic                 data_parity;   // odd parity over data
  } uk_flit_t;

  // Reverse direction of a link, per VC
  typedef struct packed {
    logic [NumVcs-1:0] credit;   // one credit returned this cycle
    logic [NumVcs-1:0] empty;    // receiver FIFO of that VC holds nothing
    logic [NumVcs-1:0] blocked;  // receiver head waits for downstream credit or tready
  } uk_link_rsp_t;

  // HEADER
  typedef enum logic {
    PKT_DATA = 1'b0,
    PKT_ACK  = 1'b1
  } uk_pkt_type_e;

  typedef enum logic {
    SPACE_UNICAST   = 1'b0,
    SPACE_MULTICAST = 1'b1
  } uk_space_e;

  // For an acknowledgment, bcast carries the CRC-6 over the other 26 header bits and
  // retransmit means an error answer to a multicast copy.
  typedef struct packed {
    uk_pkt_type_e         pkt_type;    // [31]
    uk_space_e            space;       // [30]
    logic [AddrWidth-1:0] dest;        // [29:24]
    logic [AddrWidth-1:0] source;      // [23:18]
    logic [AddrWidth-1:0] bcast;       // [17:12]
    logic                 path;        // [11] stage-m exchange
    logic                 retransmit;  // [10]
    logic                 resync;      // [9]
    logic [SeqWidth-1:0]  seq;         // [8:2]
    logic [GenWidth-1:0]  gen;         // [1:0]
  } uk_header_t;

  // FAULT LABELS
  // A box label leaves bit `stage` of `link` as don't-care.
  typedef struct packed {
    logic                  valid;
    logic                  box;
    logic [StageWidth-1:0] stage;  // 1..m, m meaning a stage-m output link
    logic [AddrWidth-1:0]  link;
  } uk_label_t;

  // Per-link error events, one set per link level
  typedef struct packed {
    logic parity;
    logic misroute;
    logic watchdog;
    logic overflow;  // flit dropped at a full FIFO
  } uk_link_event_t;

  // INGRESS STATUS
  typedef enum logic [StatusCodeWidth-1:0] {
    STATUS_NONE          = 3'd0,
    STATUS_OUTSIDE       = 3'd1,  // destination outside partition, refused
    STATUS_UNREACHABLE   = 3'd2,  // pair unreachable, refused
    STATUS_OVERLENGTH    = 3'd3,  // 17th beat, aborted in flight
    STATUS_UNDELIVERABLE = 3'd4,  // retry limit reached
    STATUS_DROPPED       = 3'd5,  // outstanding packet dropped, pair became unreachable
    STATUS_ECC           = 3'd6   // uncorrectable retransmission buffer word
  } uk_status_e;

  // NI INTERNAL
  // Acknowledgment handed from an rx to the tx of the same port for injection
  typedef struct packed {
    logic [AddrWidth-1:0] dest;
    uk_space_e            space;
    logic                 nack;
    logic [SeqWidth-1:0]  seq;
    logic [GenWidth-1:0]  gen;
  } uk_ack_req_t;

  // Acknowledgment received by an rx and handed to the tx of the same port
  typedef struct packed {
    logic [AddrWidth-1:0] source;
    uk_space_e            space;
    logic                 nack;
    logic [SeqWidth-1:0]  seq;
    logic [GenWidth-1:0]  gen;
  } uk_ack_rcv_t;

  // RUN-TIME CONFIGURATION
  typedef struct packed {
    logic [TimerWidth-1:0]     watchdog_limit;
    logic [TimerWidth-1:0]     retrans_timeout;
    logic [RetryWidth-1:0]     retry_limit;      // 0 is off
    logic [ThresholdWidth-1:0] fault_threshold;
    logic [TimerWidth-1:0]     leak_period;
  } uk_cfg_t;

  // Configuration after reset, in the registers and in the fault state registers
  localparam uk_cfg_t CfgReset = '{
      watchdog_limit: TimerWidth'(512),
      retrans_timeout: TimerWidth'(1024),
      retry_limit: RetryWidth'(4),
      fault_threshold: ThresholdWidth'(4),
      leak_period: TimerWidth'(4096)
  };

  // FUNCTIONS
  function automatic logic odd_parity32(input logic [DataWidth-1:0] data);
    return ~(^data);
  endfunction

  function automatic logic frame_parity(input logic vc, input logic head, input logic tail,
                                        input logic poison);
    return ~(vc ^ head ^ tail ^ poison);
  endfunction

  // One 32-bit word into the reflected CRC-32, bytes in little-endian order
  function automatic logic [CrcWidth-1:0] crc32_step(input logic [CrcWidth-1:0] crc,
                                                     input logic [DataWidth-1:0] data);
    logic [CrcWidth-1:0] next;
    next = crc ^ data;
    for (int bit_index = 0; bit_index < int'(DataWidth); bit_index++) begin
      next = next[0] ? ((next >> 1) ^ CrcPoly) : (next >> 1);
    end
    return next;
  endfunction

  // CRC-6 (x^6 + x + 1, initial 0), MSB first, over {header[31:18], header[11:0]}
  function automatic logic [AckCrcWidth-1:0] ack_crc6(input logic [25:0] message);
    logic [AckCrcWidth-1:0] crc;
    logic feedback;
    crc = '0;
    for (int bit_index = 25; bit_index >= 0; bit_index--) begin
      feedback = message[bit_index] ^ crc[AckCrcWidth-1];
      crc = {crc[AckCrcWidth-2:0], 1'b0};
      if (feedback) crc = crc ^ 6'h03;
    end
    return crc;
  endfunction

  function automatic uk_flit_t make_flit(input logic vc, input logic head, input logic tail,
                                         input logic poison, input logic [DataWidth-1:0] data);
    uk_flit_t flit;
    flit.valid = 1'b1;
    flit.vc = vc;
    flit.head = head;
    flit.tail = tail;
    flit.poison = poison;
    flit.frame_parity = frame_parity(vc, head, tail, poison);
    flit.data = data;
    flit.data_parity = odd_parity32(data);
    return flit;
  endfunction

  // Hamming SECDED (39,32): check bits at the end, overall parity last
  function automatic logic [EccWidth-1:0] secded_encode(input logic [DataWidth-1:0] data);
    logic [EccWidth-1:0] check;
    check[0] = ^(data & 32'h56AA_AD5B);
    check[1] = ^(data & 32'h9B33_366D);
    check[2] = ^(data & 32'hE3C3_C78E);
    check[3] = ^(data & 32'h03FC_07F0);
    check[4] = ^(data & 32'h03FF_F800);
    check[5] = ^(data & 32'hFC00_0000);
    check[6] = ^{data, check[5:0]};
    return check;
  endfunction

endpackage
