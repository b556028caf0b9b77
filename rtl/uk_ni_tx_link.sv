// Injection link sender: acknowledgment queue, credits, watchdog and the output flop.
module uk_ni_tx_link
  import uk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [AddrWidth-1:0] port_index_i,  // own port number, tied to a constant

    // Data VC from the sender
    input  logic     data_valid_i,
    input  uk_flit_t data_flit_i,
    output logic     data_grant_o,
    input  logic     data_in_worm_i,

    // Acknowledgments to inject
    input  logic                        ack_req_valid_i,
    input  uk_ack_req_t                 ack_req_i,
    output logic                        ack_req_ready_o,
    output logic        [AddrWidth-1:0] ack_dest_o,
    input  logic                        ack_path_i,
    input  logic                        ack_wait_i,       // path needs the own stage-m box
    input  logic                        ack_cut_i,        // no path, nor one to wait for
    input  logic                        box_active_i,     // own stage-m box enabled and switched in
    input  logic        [ GenWidth-1:0] gen_i,
    output logic                        ack_busy_o,
    output logic                        ack_stale_o,      // one of the previous generation queued

    input  logic [TimerWidth-1:0] watchdog_limit_i,
    output logic                  watchdog_event_o,
    output logic                  idle_o,            // credits home, no aborted tail due
    output logic                  exchange_o,        // head or worm bound for the stage-m exchange

    output uk_flit_t                  tx_fabric_flit_o,
    input  uk_link_rsp_t              fabric_tx_rsp_i,
    input  logic         [NumVcs-1:0] fabric_tx_hold_i,
    input  logic                      fabric_tx_resync_i
);

  localparam logic DataVc = 1'(VcData);
  localparam logic AckVc = 1'(VcAck);
  localparam logic [NumVcs-1:0][CreditWidth-1:0] FullCredits = {
    CreditWidth'(AckFifoDepth), CreditWidth'(DataFifoDepth)
  };

  uk_ack_req_t                               ack_head;
  logic                                      ack_head_path;
  logic                                      ack_head_wait;
  logic                                      ack_ready;
  logic                                      ack_drop;
  logic                                      ack_pop;
  logic                                      ack_queue_full;
  logic                                      ack_queue_empty;
  uk_header_t                                ack_header;
  uk_flit_t                                  ack_flit;
  logic                                      ack_grant;

  logic        [NumVcs-1:0][CreditWidth-1:0] credit_q;
  logic        [NumVcs-1:0][ TimerWidth-1:0] watchdog_q;
  logic        [NumVcs-1:0]                  watchdog_fire;
  logic        [NumVcs-1:0]                  watchdog_reload;
  logic        [NumVcs-1:0]                  abort_pending_q;
  logic        [NumVcs-1:0]                  vc_sent;
  logic        [NumVcs-1:0]                  credit_ready;
  logic                                      resync_q;
  logic                                      last_ack_q;
  logic        [NumVcs-1:0]                  abort_grant;

  uk_flit_t                                  flit_d;

  // ACKNOWLEDGMENT QUEUE
  // Two entries keep the ready towards the rx a flop output at full acknowledgment rate. Entry
  // 0 is the older one, and both are visible for the generation check.
  localparam int unsigned AckQueueDepth = 2;
  localparam int unsigned AckCountWidth = $clog2(AckQueueDepth + 1);

  typedef struct packed {
    logic        wait_box;
    logic        cut;
    logic        path;
    uk_ack_req_t request;
  } uk_ack_entry_t;

  uk_ack_entry_t [AckQueueDepth-1:0] ack_queue_q;
  logic          [AckCountWidth-1:0] ack_queue_count_q;
  logic                              ack_push;
  uk_ack_entry_t                     ack_entry_in;
  logic          [AckQueueDepth-1:0] ack_entry_stale;
  logic                              ack_first_ready;
  logic          [AckQueueDepth-1:0] ack_entry_drop;
  logic                              ack_index;

  assign ack_push = ack_req_valid_i && ack_req_ready_o;
  assign ack_entry_in = '{
          wait_box: ack_wait_i,
          cut: ack_cut_i,
          path: ack_path_i,
          request: ack_req_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_queue_count_q <= '0;
    end else if (ack_push && !ack_pop) begin
      ack_queue_count_q <= ack_queue_count_q + 1'b1;
    end else if (ack_pop && !ack_push) begin
      ack_queue_count_q <= ack_queue_count_q - 1'b1;
    end
  end

  // A pop from entry 1 leaves entry 0 in place
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < AckQueueDepth; entry++) begin
      if (ack_pop && (entry >= int'(ack_index))) begin
        if (entry < AckQueueDepth - 1) begin
          ack_queue_q[entry] <= ack_queue_q[entry+1];
        end
        if (ack_push && (AckCountWidth'(entry + 1) == ack_queue_count_q)) begin
          ack_queue_q[entry] <= ack_entry_in;
        end
      end else if (!ack_pop && ack_push && (AckCountWidth'(entry) == ack_queue_count_q)) begin
        ack_queue_q[entry] <= ack_entry_in;
      end
    end
  end

  assign ack_queue_empty = (ack_queue_count_q == '0);
  assign ack_queue_full  = (ack_queue_count_q == AckCountWidth'(AckQueueDepth));

  always_comb begin
    for (int entry = 0; entry < AckQueueDepth; entry++) begin
      ack_entry_stale[entry] = (AckCountWidth'(entry) < ack_queue_count_q) &&
                               (ack_queue_q[entry].request.gen == gen_i - 1'b1);
    end
  end

  assign ack_stale_o = |ack_entry_stale;

  // ACKNOWLEDGMENT HEADER
  always_comb begin
    ack_header.pkt_type = PKT_ACK;
    ack_header.space = ack_head.space;
    ack_header.dest = ack_head.dest;
    ack_header.source = port_index_i;
    ack_header.path = ack_head_path;
    ack_header.retransmit = ack_head.nack;
    ack_header.resync = 1'b0;
    ack_header.seq = ack_head.seq;
    ack_header.gen = ack_head.gen;
    ack_header.bcast = ack_crc6({ack_header[31:18], ack_header[11:0]});
    ack_flit = make_flit(AckVc, 1'b1, 1'b1, 1'b0, ack_header);
  end

  // The path is chosen as the request enters the queue and kept with it
  assign ack_dest_o = ack_req_i.dest;
  assign ack_busy_o = !ack_queue_empty;

  // HELD ACKNOWLEDGMENTS
  // One that needs the own stage-m box waits until the fabric has switched the box in, and the
  // entry behind it may go first. One of an older generation is dropped instead, because its
  // source ignores it and holding it could stall this port's receiver behind a switch that
  // waits for the fabric to drain. An old one with no path at all is dropped too, because it
  // could only be lost or misrouted.
  assign ack_first_ready = (ack_queue_count_q != '0) && (!ack_queue_q[0].wait_box ||
                           (box_active_i && (ack_queue_q[0].request.gen == gen_i)));

  always_comb begin
    for (int entry = 0; entry < AckQueueDepth; entry++) begin
      ack_entry_drop[entry] = (AckCountWidth'(entry) < ack_queue_count_q) &&
          (ack_queue_q[entry].wait_box || ack_queue_q[entry].cut) &&
          (ack_queue_q[entry].request.gen != gen_i);
    end
  end

  assign ack_index = !(ack_first_ready || ack_entry_drop[0]);
  assign ack_drop = ack_entry_drop[ack_index];
  assign ack_head = ack_queue_q[ack_index].request;
  assign ack_head_path = ack_queue_q[ack_index].path;
  assign ack_head_wait = ack_queue_q[ack_index].wait_box;
  assign ack_ready = (AckCountWidth'(ack_index) < ack_queue_count_q) && !ack_drop &&
                     (!ack_head_wait || (box_active_i && (ack_head.gen == gen_i)));
  assign ack_pop = ack_grant || ack_drop;

  // LINK ARBITRATION
  // A watchdog tail goes first. Data and acknowledgments alternate when both are ready, so
  // an acknowledgment waits at most one flit and a data worm pauses at most one cycle.
  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      credit_ready[vc] = (credit_q[vc] != '0) && !fabric_tx_resync_i;
    end

    abort_grant = '0;
    ack_grant = 1'b0;
    data_grant_o = 1'b0;
    flit_d = '0;

    if (abort_pending_q[VcData] && !data_in_worm_i && credit_ready[VcData]) begin
      abort_grant[VcData] = 1'b1;
      flit_d = make_flit(DataVc, 1'b0, 1'b1, 1'b1, '0);
    end else if (abort_pending_q[VcAck] && credit_ready[VcAck]) begin
      abort_grant[VcAck] = 1'b1;
      flit_d = make_flit(AckVc, 1'b0, 1'b1, 1'b1, '0);
    end else if (ack_ready && credit_ready[VcAck] && !fabric_tx_hold_i[VcAck] &&
                 !(last_ack_q && data_valid_i && credit_ready[VcData])) begin
      ack_grant = 1'b1;
      flit_d = ack_flit;
    end else if (data_valid_i && credit_ready[VcData]) begin
      data_grant_o = 1'b1;
      flit_d = data_flit_i;
    end
  end

  assign vc_sent[VcData] = data_grant_o || abort_grant[VcData];
  assign vc_sent[VcAck]  = ack_grant || abort_grant[VcAck];
  assign ack_req_ready_o = !ack_queue_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_fabric_flit_o <= '0;
      last_ack_q <= 1'b0;
    end else begin
      tx_fabric_flit_o <= flit_d;
      last_ack_q <= ack_grant;
    end
  end

  // EXCHANGE PATH
  // High from the cycle after a head with the path bit is formed or queued until the cycle
  // after its tail is on the link. A queued acknowledgment keeps the path it was given, so
  // every queued one with the bit counts.
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the path bit of the header is read here.
  uk_header_t data_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       data_head_exchange;
  logic       data_exchange_q;  // open data worm on the exchange path
  logic       ack_exchange;
  logic       exchange_q;

  assign data_header = uk_header_t'(data_flit_i.data);
  assign data_head_exchange = data_valid_i && data_flit_i.head && data_header.path;

  always_comb begin
    ack_exchange = 1'b0;
    for (int entry = 0; entry < AckQueueDepth; entry++) begin
      if ((AckCountWidth'(entry) < ack_queue_count_q) && ack_queue_q[entry].path) begin
        ack_exchange = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_exchange_q <= 1'b0;
      exchange_q <= 1'b0;
    end else begin
      if (data_grant_o && data_flit_i.head) begin
        data_exchange_q <= data_header.path;
      end else if (data_grant_o && data_flit_i.tail) begin
        data_exchange_q <= 1'b0;
      end
      exchange_q <= data_exchange_q || data_head_exchange || ack_exchange;
    end
  end

  assign exchange_o = exchange_q;

  // WATCHDOG EVENT
  // One pulse per expiry, registered like the box outputs report theirs
  logic watchdog_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_event_q <= 1'b0;
    end else begin
      watchdog_event_q <= |watchdog_fire;
    end
  end

  assign watchdog_event_o = watchdog_event_q;

  // CREDITS AND WATCHDOG
  // A watchdog expiry with an empty receiver reloads the counter, and outside a worm it also
  // sends an aborted tail so that a receiver whose worm lost its tail closes it.
  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      watchdog_fire[vc] = (watchdog_limit_i != '0) && !fabric_tx_resync_i && !resync_q &&
                          (credit_q[vc] != FullCredits[vc]) && !fabric_tx_rsp_i.credit[vc] &&
                          !fabric_tx_rsp_i.blocked[vc] &&
                          (watchdog_q[vc] + 1'b1 >= watchdog_limit_i);
      watchdog_reload[vc] = watchdog_fire[vc] && fabric_tx_rsp_i.empty[vc];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= FullCredits;
      watchdog_q <= '0;
      abort_pending_q <= '0;
      resync_q <= 1'b0;
    end else begin
      resync_q <= fabric_tx_resync_i;
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (fabric_tx_resync_i) begin
          credit_q[vc] <= '0;
        end else if (resync_q) begin
          credit_q[vc] <= FullCredits[vc];
        end else if (watchdog_reload[vc]) begin
          credit_q[vc] <= FullCredits[vc] - CreditWidth'(vc_sent[vc]);
        end else begin
          credit_q[vc] <= credit_q[vc] + CreditWidth'(fabric_tx_rsp_i.credit[vc]) -
                          CreditWidth'(vc_sent[vc]);
        end

        if (watchdog_fire[vc] || (watchdog_limit_i == '0) || fabric_tx_resync_i || resync_q ||
            (credit_q[vc] == FullCredits[vc]) || fabric_tx_rsp_i.credit[vc] ||
            fabric_tx_rsp_i.blocked[vc]) begin
          watchdog_q[vc] <= '0;
        end else begin
          watchdog_q[vc] <= watchdog_q[vc] + 1'b1;
        end

        if (watchdog_reload[vc] && !((vc == VcData) && data_in_worm_i)) begin
          abort_pending_q[vc] <= 1'b1;
        end else if (abort_grant[vc]) begin
          abort_pending_q[vc] <= 1'b0;
        end
      end
    end
  end

  // A watchdog tail could still enter the fabric, so the link is idle only without one
  assign idle_o = (credit_q == FullCredits) && (abort_pending_q == '0);

endmodule
