// Types shared by the units of the network interface transmitter.
package uk_ni_tx_pkg;

  localparam int unsigned BeatCountWidth = $clog2(uk_pkg::MaxPayloadBeats + 1);

  // Sequence field of a multicast copy sent in the unicast space
  localparam logic [uk_pkg::SeqWidth-1:0] McastCopyMark = {1'b1, {(uk_pkg::SeqWidth - 1) {1'b0}}};

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_RESERVED,     // first beat accepted, packet not launched yet
    SLOT_SENDING,      // cut-through send from the ingress in progress
    SLOT_OUTSTANDING,  // waiting for its acknowledgment
    SLOT_REPORT        // refused or dropped, waiting for the status port
  } uk_slot_state_e;

  // Ingress beat as queued for the sender. An overlength entry stands for the 17th beat. The
  // checks, the path and the generation are taken when the first beat arrives.
  typedef struct packed {
    logic [uk_pkg::DataWidth-1:0] data;
    logic                         path;
    logic                         available;
    logic                         waiting;     // path waits for a stage-m box to switch in
    logic [uk_pkg::GenWidth-1:0]  gen;
    logic                         outside;     // destination outside the partition
    logic                         multicast;   // nonzero tuser
    logic                         first;
    logic                         last;
    logic                         overlength;
    logic [uk_pkg::AddrWidth-1:0] dest;
    logic [uk_pkg::AddrWidth-1:0] bcast;       // tuser ANDed with the free-bit mask
    logic [uk_pkg::SlotWidth-1:0] slot;
  } uk_tx_beat_t;

  // Path of a pair crosses a link purged without a label
  typedef struct packed {
    logic secondary;
    logic primary;
  } uk_tx_purged_t;

  // Lowest set bit of up to 128 as a tree of 2:1 choices, seven levels deep
  localparam int unsigned FirstOneWidth = 128;
  localparam int unsigned FirstOneIndexWidth = $clog2(FirstOneWidth);

  function automatic logic [FirstOneIndexWidth:0] first_one(input logic [FirstOneWidth-1:0] bits);
    logic [FirstOneWidth-1:0] valid;
    logic [FirstOneWidth-1:0][FirstOneIndexWidth-1:0] index;
    valid = bits;
    for (int position = 0; position < FirstOneWidth; position++) begin
      index[position] = FirstOneIndexWidth'(position);
    end
    for (int level = 0; level < FirstOneIndexWidth; level++) begin
      for (int position = 0; position < (FirstOneWidth >> (level + 1)); position++) begin
        index[position] = valid[2*position] ? index[2*position] : index[2*position+1];
        valid[position] = valid[2*position] || valid[2*position+1];
      end
    end
    return {valid[0], index[0]};
  endfunction

endpackage
