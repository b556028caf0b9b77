==================
Unit testbenches
==================

The two hardest units, ``uk_box`` and ``uk_ni_tx``, have cocotb testbenches of their own.
Both were written from the interface specification and the architecture note, without
reading the unit RTL. Expected values come from small Python models in the
testbench folders, and zlib computes every CRC-32.

``dv/unit/run_units.py`` holds every unit bench, these two and the designers' smoke
benches, each with its sources, top, test modules and options. It builds each bench once
with Verilator (``--assert``, random initial state) in ``build/unit/<bench>``, runs its
tests and prints a verdict per test (``python dv/unit/run_units.py box ni_tx``, or no
name for all benches side by side). ``make test`` runs it beside the top-level tests. A
test that has no result, or whose bench does not build, counts as failed. Tests listed
in ``dv/known_issues.txt`` are reported but not counted as failures.

Both testbenches play the link partners themselves (``dv/unit/link_model.py``):

* The upstream sender keeps one credit counter per VC, sends only with a credit and flags
  a credit returned above the FIFO depth.
* The downstream receiver holds a FIFO per VC (4 data, 2 acknowledgment entries), pops a
  flit at the earliest in the cycle after it arrived and returns the credit as a pulse in
  the next cycle. It reports empty when its FIFO of that VC holds nothing and blocked
  while a stall holds a nonempty FIFO. A flit that arrives with the FIFO full at the start
  of the cycle is a flit sent without a credit and fails the test.
* Every sent flit must have good framing and data parity, and an idle cycle must be all
  zero.

Box testbench
=============

The wrapper ``dv/unit/box/uk_box_tb.sv`` holds three boxes at ``NumPorts`` = 64 and
``BoxIndex`` = 21, at stage m (6), stage 3 and stage 0, so one build covers all three.
A test drives one box and keeps the other two idle.

The model (``box_model.py``) applies the receiver checks of the link rules to every flit
as it is sent, and queues the flits that must leave per input, VC and output. The output
checker takes a head from either input, then insists on that input's worm until its tail
on that output VC. Worms from the two inputs may therefore interleave in any order the
arbiters choose, but never within one output VC. Event outputs are counted and compared
per input with the model at the end of each run. Broadcast flits must leave both outputs
in the same cycle. ``out_credits_home_o`` must match the credits outstanding on the link
wherever that count has been steady for three cycles, and ``out_worm_open_o`` must be high
inside a worm and low between worms (cycles that carry a head or a tail are not checked).

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``zero_load_latency``
     - every flit of a lone worm leaves exactly two cycles after it arrives, at one flit
       per cycle, for both inputs, outputs and VCs at all three stages
   * - ``broadcast_worms``
     - broadcast worms at stage 3 and stage 0 beside unicast traffic, with back-pressure
       on one output, and ``in_mcast_present_o`` while one is open
   * - ``random_stage_m``, ``random_middle_stage``, ``random_stage_0``
     - two seeds of 4,000 cycles each: random worms of 1 to 16 payload flits on both VCs,
       broadcasts (one at a time), misrouted heads, data parity errors on heads and bodies,
       orphan bodies, framing errors, and receiver stalls with starvation windows of 120
       cycles; then a drain, with credits home, no open worm, inputs empty and no watchdog
       event
   * - ``random_forced``
     - the same traffic through a forced box, where exchanges and broadcasts are dropped
       and counted as firewall events
   * - ``forced_isolation``
     - a forced box carries a fixed straight stream on half 0, once alone and once beside
       heavy half 1 traffic with firewall drops and back-pressure, and output 0 must carry
       the same flits in the same cycles both times
   * - ``reset_mid_traffic``
     - reset during random traffic at each stage, idle outputs in reset, a head in the
       first cycle after reset, then random traffic again
   * - ``head_while_open``
     - a head on a VC with an open worm closes that worm with an aborted tail first
   * - ``output_hold``
     - a held output VC finishes its open worm, starts no new one, and the other VC runs
   * - ``output_resync``
     - nothing is sent during resync, and the rest of a waiting worm flows after it
   * - ``input_overflow``
     - a flit sent without a credit is dropped and counted as an overflow
   * - ``credit_watchdog``
     - lost credits with an empty receiver give one watchdog event and one aborted tail,
       about ``watchdog_limit_i`` cycles after the head
   * - ``purge_output``
     - a dead output sends nothing and every credit returns upstream
   * - ``purge_open_worm``
     - an output declared dead in the middle of a worm sends at most one aborted tail, and
       the rest of that worm and a later worm return their credits
   * - ``dead_input``
     - a dead input closes its open worm with an aborted tail, reports empty and is ignored
   * - ``broadcast_reservation``
     - a broadcast head leaves within 50 cycles while the other input streams unicast
       worms that alternate between the outputs
   * - ``blocked_status``
     - an input reports blocked while its head waits for downstream credit, and while it
       waits for an output that another worm holds
   * - ``data_beside_acknowledgments``
     - with both inputs streaming acknowledgments to one output, every data head leaves
       within four cycles

The specification leaves some points open, and the model takes these readings:

* Every flit with good framing and bad data parity counts one parity event, also when its
  worm is being dropped.
* A head that arrives while a dropped worm is still draining ends the drop silently,
  because nothing of that worm went downstream.
* The data word of an aborted tail is not checked.

Misrouted heads are never combined with a forced box, and a worm carries at most one
injected error, so the order of the receiver checks is not tested. After a purge in the
middle of a worm the aborted tail is allowed but not required, because the specification
sends it only where it can be sent. ``out_credits_home_o`` and ``out_worm_open_o`` are
not checked in the cycle they change, nor in the resync, watchdog, purge, dead-input and
overflow tests, where the counters legitimately differ from what the link carried.

NI tx testbench
===============

``uk_ni_tx`` is built alone at ``NumPorts`` = 64 and ``port_index_i`` = 37. The testbench
drives the ingress with AXI4-Stream rules (``tvalid`` stays high until the beat is taken),
and drives ``tdest`` and ``tuser`` with noise after the first beat of a packet. It plays
the downstream receiver of the injection link, the rx of its own port on both
acknowledgment interfaces, the partition controller and the fault manager.

The model (``ni_tx_model.py``) computes, for each ingress packet, the partition check,
the primary and secondary paths of both directions against the labels, stage-m enables
and activity and stage-0 bypasses, and then the status code or the expected worm: header
fields, per-destination sequence number, payload and CRC-32. Acknowledgment flits carry
the CRC-6 of the header. Data worms must appear on VC 0 in ingress order and
acknowledgments on VC 1 in request order. Status reports must match in code, destination
and order.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``zero_load_packet``
     - head on the link at most two cycles after the first beat is taken, then one flit
       per cycle and the CRC tail
   * - ``ingress_line_rate``
     - with credits to spare, the beats of 16-, 7- and 2-beat packets are taken in
       consecutive cycles
   * - ``refusals``
     - destinations outside the partition (code 1) and unreachable pairs (code 2) are
       consumed whole, reported once and send nothing
   * - ``random_traffic``
     - two seeds of 300 packets over a random fault view with primary and secondary paths,
       refusals and over-length packets, acknowledgment requests, link stalls, ingress
       gaps, and acknowledgments returned 20 to 90 cycles after each tail
   * - ``slots_and_acknowledgments``
     - a fifth packet waits with four outstanding, acknowledgments of another generation or
       destination free nothing, a cumulative acknowledgment frees several slots
   * - ``overlength_abort``
     - a 21-beat packet ends in an aborted tail after 16 payload flits, reports code 3,
       frees its slot and keeps the sequence number
   * - ``acknowledgment_injection``
     - acknowledgments on the secondary path leave while a 16-beat data worm is on the link
   * - ``holds_and_resync``
     - partition hold keeps ``tready`` low, a data VC hold stops the head but not
       acknowledgments, nothing is sent during resync and the packet completes after it,
       and ``tx_part_idle_o`` follows the outstanding packets
   * - ``retransmission_timer``
     - an unanswered packet and the one behind it are resent in order with the retransmit
       flag and a recomputed CRC, about ``retrans_timeout`` cycles after the first tail
   * - ``generation_change``
     - a generation bump resends both outstanding packets at once on the new path with the
       new generation
   * - ``retry_limit``
     - after two resends the packet is reported with code 4, and the next packet to that
       destination carries the resync flag and the next number
   * - ``pair_becomes_unreachable``
     - outstanding packets of a pair that loses its paths are reported with code 5 and not
       resent, a new packet is refused, and after the paths return the next packet resyncs
   * - ``reset_mid_traffic``
     - reset during a packet, ``tready`` low in reset and in the first cycle after it with a
       beat waiting, then clean traffic
   * - ``buffer_errors``
     - a single-bit error in a stored payload word is corrected in the resend, a
       double-bit error drops the packet with code 6, and the next packet resyncs
   * - ``multicast_token_and_header``
     - no multicast head before the token grant, header with the masked broadcast field and
       the multicast space, CRC tail, one release pulse with the tail and no request after it
   * - ``multicast_waits_for_unicast``
     - a multicast waits while a unicast to a member is outstanding, and a unicast to a
       member waits until every member has answered the multicast
   * - ``multicast_missing_member``
     - a member that does not answer gets a unicast copy in the multicast space, with the
       same number and payload, after the timeout
   * - ``multicast_bypassed_stage0``
     - with broadcast bit 0 clear, d0 unlike s0 and a member's stage-0 box bypassed, no tree
       is launched and every member gets a copy on its own path
   * - ``multicast_member_off_tree``
     - a member whose primary path has a label gets a copy on its secondary path beside
       the tree
   * - ``multicast_numbers_differ``
     - three multicasts to the same members, each answered, carry different numbers
   * - ``resend_order_reused_slots``
     - resends to one destination leave oldest first, by sequence number, when reused
       slots hold the packets out of age order
   * - ``retry_drop_resync_oldest``
     - after a retry-limit drop, the oldest packet left carries the resync flag on every
       resend and the younger ones never do

The model takes these readings where the specification is silent:

* Sequence numbers start at 0 after reset, and the first packet to a destination has no
  resync flag. The three high bits of ``seq`` are zero for unicast.
* A resent copy after a generation bump has the retransmit flag set.
* Code 5 is reported once per dropped packet.
* A resend that meets an uncorrectable word may already have started. It then ends in an
  aborted tail before that word, and the packet is dropped as if it had not been resent.

The multicast number itself is not predicted, because the specification does not give
the mirror values after reset. Its tests check that copies share the tree's number and
that consecutive numbers differ.

Not covered yet: error answers (``nack``) to multicast copies, acknowledgments of a pair that is
unreachable, and the credit watchdog of the injection link. Link parity and
framing errors do not apply to this unit, whose input is the ingress port.
