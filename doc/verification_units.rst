================
Unit testbenches
================

The two hardest units, ``uk_box`` and ``uk_ni_tx``, have cocotb testbenches of their own,
written from the interface specification and the architecture note without reading the
unit RTL. Expected values come from small Python models in the testbench folders, and
zlib computes every CRC-32.

``dv/unit/run_units.py`` holds every unit bench, these two and the designers' smoke
benches. It builds each once with Verilator (``--assert``, random initial state) in
``build/unit/<bench>`` and prints a verdict per test (``python dv/unit/run_units.py box
ni_tx``, or no name for all). ``make test`` runs it beside the top-level tests. A test with
no result, or whose bench does not build, counts as failed, and tests listed in
``dv/known_issues.txt`` are reported but not counted.

Both testbenches play the link partners (``dv/unit/link_model.py``):

* The upstream sender keeps one credit counter per VC, sends only with a credit and flags
  a credit returned above the FIFO depth.
* The downstream receiver holds a FIFO per VC (4 data, 2 acknowledgment entries), pops a
  flit at the earliest in the cycle after it arrived and returns the credit as a pulse in
  the next cycle. It reports empty and blocked as a box does. A flit that arrives with the
  FIFO full is a flit sent without a credit and fails the test.
* Every sent flit must have good framing and data parity, and an idle cycle must be all
  zero.

Box testbench
=============

The wrapper ``dv/unit/box/uk_box_tb.sv`` holds three boxes at 64 ports and box 21, at
stage m (6), stage 3 and stage 0, and a test drives one of them. The model
(``box_model.py``) applies the receiver checks to every flit as it is sent and queues the
flits that must leave per input, VC and output. Worms from the two inputs may interleave in
any order but never within one output VC. Events are compared per input with the model at
the end of each run, broadcast flits must leave both outputs in the same cycle, and
``out_credits_home_o`` and ``out_worm_open_o`` are checked wherever the link has been
steady.

.. csv-table::
   :header: test, what it checks
   :widths: 30, 70

   ``zero_load_latency``, "every flit of a lone worm leaves two cycles after it arrives at one flit per cycle, for both inputs, outputs and VCs at all three stages"
   ``broadcast_worms``, "broadcasts at stage 3 and 0 beside unicast traffic, back-pressure on one output, ``in_mcast_present_o``"
   "``random_stage_m``, ``random_middle_stage``, ``random_stage_0``", "two seeds of 4,000 cycles: worms of 1 to 16 flits on both VCs, broadcasts, misrouted heads, parity errors, orphan bodies, framing errors and receiver stalls, then a clean drain"
   ``random_forced``, "the same through a forced box, where exchanges and broadcasts are dropped as firewall events"
   ``forced_isolation``, "output 0 of a forced box carries the same flits in the same cycles with and without heavy traffic on half 1"
   ``reset_mid_traffic``, "reset under traffic at each stage, idle outputs in reset, a head in the first cycle after it"
   ``head_while_open``, a head on a VC with an open worm closes it with an aborted tail first
   ``output_hold``, "a held output VC finishes its worm and starts no new one, the other VC runs"
   ``output_resync``, "nothing is sent in resync, and the waiting worm flows after it"
   ``input_overflow``, a flit sent without a credit is dropped and counted as an overflow
   ``credit_watchdog``, "lost credits with an empty receiver give one event and one aborted tail after ``watchdog_limit_i``"
   ``purge_output``, a dead output sends nothing and every credit returns upstream
   ``purge_open_worm``, "an output dead mid-worm sends at most one aborted tail, the rest returns its credits"
   ``dead_input``, "a dead input closes its worm, reports empty and is ignored"
   ``broadcast_reservation``, a broadcast head leaves within 50 cycles beside alternating unicast worms
   ``blocked_status``, an input reports blocked while its head waits for credit or for a held output
   ``data_beside_acknowledgments``, every data head leaves within four cycles beside two acknowledgment streams

The model reads the specification in three open points. Every flit with good framing and
bad data parity counts one parity event, also in a dropped worm. A head that arrives while
a dropped worm drains ends the drop silently. The data word of an aborted tail is not
checked. Misrouted heads are never combined with a forced box and a worm carries at most
one injected error, so the order of the receiver checks is not tested. After a purge
mid-worm the aborted tail is allowed but not required.

NI tx testbench
===============

``uk_ni_tx`` is built alone at 64 ports as port 37. The testbench drives the ingress by
AXI4-Stream rules, with noise on ``tdest`` and ``tuser`` after the first beat, and plays
the injection link's receiver, the own rx, the partition controller and the fault manager.
The model (``ni_tx_model.py``) computes the partition check, the paths of both directions
against labels, enables and bypasses, and then the status code or the expected worm with
its sequence number, payload and CRC. Data worms must appear on VC 0 in ingress order and
acknowledgments on VC 1 in request order, and status reports must match in code,
destination and order.

.. csv-table::
   :header: test, what it checks
   :widths: 30, 70

   ``zero_load_packet``, "head at most two cycles after the first beat, then one flit per cycle and the CRC tail"
   ``ingress_line_rate``, "16-, 7- and 2-beat packets taken in consecutive cycles"
   ``refusals``, "codes 1 and 2, consumed whole, reported once, nothing sent"
   ``random_traffic``, "two seeds of 300 packets over a random fault view with refusals, over-length packets, stalls, gaps and acknowledgments 20 to 90 cycles after each tail"
   ``slots_and_acknowledgments``, "a fifth packet waits, foreign acknowledgments free nothing, a cumulative one frees several"
   ``overlength_abort``, "a 21-beat packet ends in an aborted tail after 16 flits, code 3, sequence number kept"
   ``acknowledgment_injection``, acknowledgments on the secondary path leave during a 16-beat worm
   ``holds_and_resync``, "partition hold, data VC hold, resync, and ``tx_part_idle_o``"
   ``retransmission_timer``, "two packets resent in order with the retransmit flag and a new CRC after the timeout"
   ``generation_change``, a bump resends both outstanding packets at once on the new path
   ``retry_limit``, "code 4 after two resends, the next packet carries resync"
   ``pair_becomes_unreachable``, "code 5 for outstanding packets, refusal, resync after the paths return"
   ``reset_mid_traffic``, "``tready`` low in reset and in the first cycle after it, then clean traffic"
   ``buffer_errors``, "single-bit error corrected in the resend, double-bit error dropped with code 6"
   ``multicast_token_and_header``, "no head before the grant, masked header, CRC tail, one release pulse"
   ``multicast_waits_for_unicast``, a multicast and a unicast to a member wait for each other
   ``multicast_missing_member``, a silent member gets a unicast copy with the same number and payload
   ``multicast_bypassed_stage0``, "no tree with a member's stage-0 box bypassed, a copy per member"
   ``multicast_member_off_tree``, a labelled member gets a copy on its secondary path
   ``multicast_numbers_differ``, three answered multicasts to one set carry different numbers
   ``resend_order_reused_slots``, resends leave oldest first when reused slots are out of age order
   ``retry_drop_resync_oldest``, "after a drop only the oldest packet left carries resync, on every resend"
   ``idle_waits_for_link``, "partition idle stays low while credits are held and then lost, until the watchdog's aborted tail"
   ``exchange_flag``, the exchange flag over exchange and straight worms and acknowledgments
   "``purged_link_primary``, ``purged_link_both_paths``, ``purged_link_multicast_branch``", "a purged link on the primary path, on both paths (refusal, code 5, resync after release) and before a multicast member"

Where the specification is silent the model takes these readings. Sequence numbers start
at 0 after reset and the first packet has no resync flag. A resent copy after a bump has
the retransmit flag. Code 5 is reported once per dropped packet. A resend that meets an
uncorrectable word may already have started, and then ends in an aborted tail. The
multicast number itself is not predicted, because its reset value is not specified, so
the tests check that copies share the tree's number and consecutive numbers differ.

Not covered yet: error answers to multicast copies, acknowledgments of an unreachable
pair, and the injection link's credit watchdog.
