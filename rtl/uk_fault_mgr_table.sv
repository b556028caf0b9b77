// Label table: software entries, automatic labels, box inference and overflow purge.
module uk_fault_mgr_table
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // SOFTWARE
    input logic                      commit_i,
    input uk_label_t [NumLabels-1:0] sw_labels_i,
    input logic      [ NumBoxes-1:0] sw_stagem_fault_i,
    input logic      [ NumBoxes-1:0] sw_stage0_fault_i,
    input logic                      sw_force_i,

    // PICKED LINK
    input  logic                  pick_valid_i,
    input  logic [StageWidth-1:0] pick_level_i,
    input  logic [  LogPorts-1:0] pick_link_i,
    output logic                  pick_taken_o,

    // TABLE
    output uk_label_t [NumLabels-1:0]               labels_o,
    output logic      [NumLabels-1:0]               auto_o,
    output logic      [ NumBoxes-1:0]               stagem_fault_o,
    output logic      [ NumBoxes-1:0]               stage0_fault_o,
    output logic                                    force_o,
    output logic      [   LogPorts:0][NumPorts-1:0] purge_o,
    output logic      [   LogPorts:0][NumPorts-1:0] reraise_o,       // purged links to pick again
    output logic                                    changed_o,
    output logic                                    overflow_o
);

  localparam int unsigned IndexWidth = $clog2(NumLabels);

  // STATE
  uk_label_t [ NumLabels-1:0]               labels_q;
  logic      [ NumLabels-1:0]               auto_q;
  logic      [  NumBoxes-1:0]               sw_stagem_q;
  logic      [  NumBoxes-1:0]               sw_stage0_q;
  logic      [  NumBoxes-1:0]               auto_stagem_q;
  logic      [  NumBoxes-1:0]               auto_stage0_q;
  logic                                     force_q;
  logic      [    LogPorts:0][NumPorts-1:0] purge_q;
  uk_label_t [ NumLabels-1:0]               displaced_q;  // automatic labels a commit overwrote

  // REQUEST
  // A displaced label goes before a picked link. Nothing is allocated in a commit cycle.
  logic                                     request_valid;
  logic                                     request_queued;
  logic      [IndexWidth-1:0]               request_slot;
  logic      [StageWidth-1:0]               request_stage;
  logic      [  LogPorts-1:0]               request_link;
  logic                                     request_box;

  always_comb begin
    request_queued = 1'b0;
    request_slot   = '0;
    for (int unsigned slot = NumLabels; slot > 0; slot--) begin
      if (displaced_q[slot-1].valid) begin
        request_queued = 1'b1;
        request_slot   = IndexWidth'(slot - 1);
      end
    end
    if (request_queued) begin
      request_stage = displaced_q[request_slot].stage;
      request_link  = displaced_q[request_slot].link[LogPorts-1:0];
      request_box   = displaced_q[request_slot].box;
    end else begin
      request_stage = pick_level_i;
      request_link  = pick_link_i;
      request_box   = 1'b0;
    end
    request_valid = !commit_i && (request_queued || pick_valid_i);
  end

  assign pick_taken_o = request_valid && !request_queued;

  // MATCH AGAINST THE TABLE
  logic [  LogPorts-1:0] sibling_out;  // other output of the same box
  logic [  LogPorts-1:0] sibling_in;  // other input of the same stage-0 box
  logic                  link_covered;
  logic                  sibling_covered;
  logic                  merge_out;
  logic                  merge_in;
  logic [IndexWidth-1:0] merge_slot;
  logic                  free_found;
  logic [IndexWidth-1:0] free_slot;

  always_comb begin
    uk_label_t held;
    logic plain_auto;
    held            = '0;
    plain_auto      = 1'b0;
    sibling_out     = request_link ^ pair_bit(request_stage);
    sibling_in      = request_link ^ LogPorts'(1);
    link_covered    = 1'b0;
    sibling_covered = 1'b0;
    merge_out       = 1'b0;
    merge_in        = 1'b0;
    merge_slot      = '0;
    free_found      = 1'b0;
    free_slot       = '0;
    for (int unsigned slot = NumLabels; slot > 0; slot--) begin
      held = labels_q[slot-1];
      plain_auto = held.valid && auto_q[slot-1] && !held.box && (held.stage == request_stage);
      if (covers(held, request_stage, request_link)) link_covered = 1'b1;
      if (covers(held, request_stage, sibling_out)) sibling_covered = 1'b1;
      if (!request_box && plain_auto && (held.link[LogPorts-1:0] == sibling_out)) begin
        merge_out  = 1'b1;
        merge_slot = IndexWidth'(slot - 1);
      end
      if (!held.valid) begin
        free_found = 1'b1;
        free_slot  = IndexWidth'(slot - 1);
      end
    end
    // Both inputs of a stage-0 box are the stage-1 links 2b and 2b+1.
    if (!merge_out && !request_box && (request_stage == StageWidth'(1))) begin
      for (int unsigned slot = NumLabels; slot > 0; slot--) begin
        held = labels_q[slot-1];
        if (held.valid && auto_q[slot-1] && !held.box && (held.stage == StageWidth'(1)) &&
            (held.link[LogPorts-1:0] == sibling_in)) begin
          merge_in   = 1'b1;
          merge_slot = IndexWidth'(slot - 1);
        end
      end
    end
  end

  // ALLOCATION
  typedef enum logic [2:0] {
    ACTION_NONE,
    ACTION_STAGE0,   // stage-0 box bypass
    ACTION_STAGEM,   // stage-m box bypass, slot freed
    ACTION_TO_BOX,   // held link label widened to a box label
    ACTION_NEW,      // new label in a free slot
    ACTION_OVERFLOW  // no slot: purge the link
  } uk_action_e;

  uk_action_e action;
  logic [NumBoxes-1:0] request_box_bit;

  assign request_box_bit = NumBoxes'(1) << request_link[LogPorts-1:1];

  always_comb begin
    action = ACTION_NONE;
    if (request_valid) begin
      if (request_stage == '0) begin
        action = ACTION_STAGE0;
      end else if (link_covered && (!request_box || sibling_covered)) begin
        action = ACTION_NONE;
      end else if (merge_out && (32'(request_stage) == LogPorts)) begin
        action = ACTION_STAGEM;
      end else if (merge_out) begin
        action = ACTION_TO_BOX;
      end else if (merge_in) begin
        action = ACTION_STAGE0;
      end else if (free_found) begin
        action = ACTION_NEW;
      end else begin
        action = ACTION_OVERFLOW;
      end
    end
  end

  // NEXT TABLE
  uk_label_t [NumLabels-1:0]               labels_d;
  logic      [NumLabels-1:0]               auto_d;
  uk_label_t [NumLabels-1:0]               displaced_d;
  logic      [ NumBoxes-1:0]               auto_stagem_d;
  logic      [ NumBoxes-1:0]               auto_stage0_d;
  logic      [   LogPorts:0][NumPorts-1:0] purge_d;
  logic                                    table_enable;

  always_comb begin
    uk_label_t entry;
    entry         = '0;
    labels_d      = labels_q;
    auto_d        = auto_q;
    displaced_d   = displaced_q;
    auto_stagem_d = auto_stagem_q;
    auto_stage0_d = auto_stage0_q;
    purge_d       = purge_q;

    if (commit_i) begin
      // A software entry replaces the slot. An automatic label survives a commit that
      // leaves its slot empty, so a commit never loses a label software has not seen.
      for (int unsigned slot = 0; slot < NumLabels; slot++) begin
        entry = normalize_label(sw_labels_i[slot]);
        if (entry.valid) begin
          labels_d[slot] = entry;
          auto_d[slot]   = 1'b0;
          if (auto_q[slot] && (labels_q[slot] != entry)) begin
            displaced_d[slot] = labels_q[slot];
          end
        end else if (!auto_q[slot]) begin
          labels_d[slot] = '0;
        end
      end
      auto_stagem_d = auto_stagem_q & ~sw_stagem_fault_i;
      auto_stage0_d = auto_stage0_q & ~sw_stage0_fault_i;
      purge_d       = '0;
    end else begin
      if (request_queued && request_valid) begin
        displaced_d[request_slot] = '0;
      end
      case (action)
        ACTION_STAGE0: begin
          auto_stage0_d = auto_stage0_q | request_box_bit;
          if (merge_in && (request_stage != '0)) begin
            labels_d[merge_slot] = '0;
            auto_d[merge_slot]   = 1'b0;
          end
        end
        ACTION_STAGEM: begin
          auto_stagem_d        = auto_stagem_q | request_box_bit;
          labels_d[merge_slot] = '0;
          auto_d[merge_slot]   = 1'b0;
        end
        ACTION_TO_BOX: begin
          labels_d[merge_slot].box = 1'b1;
        end
        ACTION_NEW: begin
          labels_d[free_slot] = make_label(request_stage, request_link, request_box);
          auto_d[free_slot]   = 1'b1;
        end
        ACTION_OVERFLOW: begin
          purge_d[request_stage][request_link] = 1'b1;
          if (request_box) begin
            purge_d[request_stage][sibling_out] = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  assign table_enable = commit_i || request_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      labels_q      <= '0;
      auto_q        <= '0;
      displaced_q   <= '0;
      auto_stagem_q <= '0;
      auto_stage0_q <= '0;
      purge_q       <= '0;
    end else if (table_enable) begin
      labels_q      <= labels_d;
      auto_q        <= auto_d;
      displaced_q   <= displaced_d;
      auto_stagem_q <= auto_stagem_d;
      auto_stage0_q <= auto_stage0_d;
      purge_q       <= purge_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_stagem_q <= '0;
      sw_stage0_q <= '0;
      force_q     <= 1'b0;
    end else if (commit_i) begin
      sw_stagem_q <= sw_stagem_fault_i;
      sw_stage0_q <= sw_stage0_fault_i;
      force_q     <= sw_force_i;
    end
  end

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_o  <= 1'b0;
      overflow_o <= 1'b0;
      reraise_o  <= '0;
    end else begin
      changed_o  <= commit_i || (action != ACTION_NONE);
      overflow_o <= (action == ACTION_OVERFLOW);
      if (commit_i) begin
        reraise_o <= purge_q;
      end else begin
        reraise_o <= '0;
      end
    end
  end

  // OUTPUTS
  assign labels_o       = labels_q;
  assign auto_o         = auto_q;
  assign stagem_fault_o = sw_stagem_q | auto_stagem_q;
  assign stage0_fault_o = sw_stage0_q | auto_stage0_q;
  assign force_o        = force_q;
  assign purge_o        = purge_q;

  // FUNCTIONS
  // Output links of one box differ in bit `stage`, or in bit 0 at stage m.
  function automatic logic [LogPorts-1:0] pair_bit(input logic [StageWidth-1:0] stage);
    if (32'(stage) >= LogPorts) begin
      return LogPorts'(1);
    end
    return LogPorts'(1) << stage;
  endfunction

  function automatic logic covers(input uk_label_t label, input logic [StageWidth-1:0] stage,
                                  input logic [LogPorts-1:0] link);
    logic [LogPorts-1:0] care;
    care = label.box ? ~pair_bit(label.stage) : '1;
    return label.valid && (label.stage == stage) &&
        (((label.link[LogPorts-1:0] ^ link) & care) == '0);
  endfunction

  // A label outside stages 1 to m is held as invalid.
  function automatic uk_label_t normalize_label(input uk_label_t label);
    if (label.valid && (label.stage != '0) && (32'(label.stage) <= LogPorts)) begin
      return label;
    end
    return '0;
  endfunction

  function automatic uk_label_t make_label(input logic [StageWidth-1:0] stage,
                                           input logic [LogPorts-1:0] link, input logic box);
    uk_label_t label;
    label.valid = 1'b1;
    label.box   = box;
    label.stage = stage;
    label.link  = AddrWidth'(link);
    return label;
  endfunction

endmodule
