// Path choice for one source and destination pair against the fault labels.
module uk_ni_tx_path
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits above the port count are unused in reduced builds.
    input logic [AddrWidth-1:0] source_i,
    input logic [AddrWidth-1:0] dest_i,
    input uk_label_t [NumLabels-1:0] labels_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumBoxes-1:0] stagem_enable_i,
    input logic [NumBoxes-1:0] stagem_active_i,
    input logic [NumBoxes-1:0] stage0_bypass_i,
    input uk_ni_tx_pkg::uk_tx_purged_t purged_i,  // paths across a purged link
    output logic path_o,  // 1 takes the secondary path
    output logic available_o,
    output logic wait_o  // secondary path waits for its box
);

  localparam int unsigned BoxWidth = LogPorts - 1;

  logic [LogPorts-1:0] source;
  logic [LogPorts-1:0] dest;
  logic [BoxWidth-1:0] source_box;
  logic [BoxWidth-1:0] dest_box;
  logic [NumLabels-1:0] primary_hit;
  logic [NumLabels-1:0] secondary_hit;
  logic primary_usable;
  logic secondary_usable;
  logic secondary_exists;
  logic secondary_pending;
  logic primary_good;
  logic secondary_good;

  assign source = source_i[LogPorts-1:0];
  assign dest = dest_i[LogPorts-1:0];
  assign source_box = source[LogPorts-1:1];
  assign dest_box = dest[LogPorts-1:1];

  // BYPASSED STAGE-0 BOX AND STAGE-M EXCHANGE
  // Behind a bypassed stage-0 box bit 0 must already be right at the stage-1 output.
  assign primary_usable = !stage0_bypass_i[dest_box] || (source[0] == dest[0]);
  assign secondary_usable = !stage0_bypass_i[dest_box] || (source[0] != dest[0]);
  assign secondary_exists = stagem_enable_i[source_box] && stagem_active_i[source_box];
  assign secondary_pending = stagem_enable_i[source_box] && !stagem_active_i[source_box];

  // LABEL MATCH
  // The stage-i link of the primary path is d[m-1..i] s[i-1..0], the secondary flips bit 0.
  // A box label frees the bit that its box exchanges: bit `stage`, or bit 0 at stage m.
  always_comb begin
    for (int label = 0; label < NumLabels; label++) begin
      logic [LogPorts-1:0] low_mask;
      logic [LogPorts-1:0] care_mask;
      logic [LogPorts-1:0] primary_link;
      logic [LogPorts-1:0] secondary_link;
      logic [StageWidth-1:0] free_bit;
      logic in_range;

      free_bit = (labels_i[label].stage == StageWidth'(LogPorts)) ? '0 : labels_i[label].stage;
      for (int bit_index = 0; bit_index < LogPorts; bit_index++) begin
        low_mask[bit_index]  = (StageWidth'(bit_index) < labels_i[label].stage);
        care_mask[bit_index] = !(labels_i[label].box && (StageWidth'(bit_index) == free_bit));
      end
      primary_link = (dest & ~low_mask) | (source & low_mask);
      secondary_link = primary_link ^ LogPorts'(1);
      in_range = labels_i[label].valid && (labels_i[label].stage != '0) &&
                 (labels_i[label].stage <= StageWidth'(LogPorts));
      primary_hit[label] = in_range &&
          (((labels_i[label].link[LogPorts-1:0] ^ primary_link) & care_mask) == '0);
      secondary_hit[label] = in_range &&
          (((labels_i[label].link[LogPorts-1:0] ^ secondary_link) & care_mask) == '0);
    end
  end

  // CHOICE
  assign primary_good = primary_usable && (primary_hit == '0) && !purged_i.primary;
  assign secondary_good = secondary_exists && secondary_usable && (secondary_hit == '0) &&
                          !purged_i.secondary;
  assign path_o = !primary_good;
  assign available_o = primary_good || secondary_good;

  // An enabled box that the fabric has not switched in yet will be in the path
  assign wait_o = !primary_good && secondary_pending && secondary_usable &&
                  (secondary_hit == '0) && !purged_i.secondary;

endmodule
