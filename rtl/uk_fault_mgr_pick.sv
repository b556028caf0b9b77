// Three-stage pick of one flagged link over every link level.
module uk_fault_mgr_pick
  import uk_pkg::*;
#(
    parameter  int unsigned NumLevels  = 7,
    parameter  int unsigned NumLinks   = 64,
    localparam int unsigned LinkWidth  = $clog2(NumLinks),
    localparam int unsigned LevelWidth = $clog2(NumLevels),
    localparam int unsigned GroupSize  = (NumLinks < 8) ? NumLinks : 8,
    localparam int unsigned GroupWidth = $clog2(GroupSize),
    localparam int unsigned NumGroups  = NumLinks / GroupSize
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumLevels-1:0][NumLinks-1:0] request_i,
    input logic                               taken_i,    // pick used this cycle

    output logic                  valid_o,
    output logic [LevelWidth-1:0] level_o,
    output logic [ LinkWidth-1:0] link_o
);

  localparam int unsigned Depth = 3;

  // GROUPS OF EIGHT
  logic [NumLevels-1:0][NumGroups-1:0]                 group_any_q;
  logic [NumLevels-1:0][NumGroups-1:0][GroupWidth-1:0] group_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_any_q   <= '0;
      group_index_q <= '0;
    end else begin
      for (int unsigned level = 0; level < NumLevels; level++) begin
        for (int unsigned group = 0; group < NumGroups; group++) begin
          group_any_q[level][group]   <= 1'b0;
          group_index_q[level][group] <= '0;
          for (int unsigned entry = GroupSize; entry > 0; entry--) begin
            if (request_i[level][group*GroupSize+entry-1]) begin
              group_any_q[level][group]   <= 1'b1;
              group_index_q[level][group] <= GroupWidth'(entry - 1);
            end
          end
        end
      end
    end
  end

  // LEVELS
  logic [NumLevels-1:0]                level_any_q;
  logic [NumLevels-1:0][LinkWidth-1:0] level_link_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_any_q  <= '0;
      level_link_q <= '0;
    end else begin
      for (int unsigned level = 0; level < NumLevels; level++) begin
        level_any_q[level]  <= |group_any_q[level];
        level_link_q[level] <= '0;
        for (int unsigned group = NumGroups; group > 0; group--) begin
          if (group_any_q[level][group-1]) begin
            level_link_q[level] <= LinkWidth'((group - 1) * GroupSize) +
                LinkWidth'(group_index_q[level][group-1]);
          end
        end
      end
    end
  end

  // OUTPUT
  // A taken pick is still in the two stages behind it, so the output is blanked for the
  // pipeline depth after a take.
  logic                  pick_valid_q;
  logic [LevelWidth-1:0] pick_level_q;
  logic [ LinkWidth-1:0] pick_link_q;
  logic [           1:0] blank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_level_q <= '0;
      pick_link_q  <= '0;
    end else begin
      pick_valid_q <= |level_any_q;
      pick_level_q <= '0;
      pick_link_q  <= '0;
      for (int unsigned level = NumLevels; level > 0; level--) begin
        if (level_any_q[level-1]) begin
          pick_level_q <= LevelWidth'(level - 1);
          pick_link_q  <= level_link_q[level-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blank_q <= '0;
    end else if (taken_i) begin
      blank_q <= 2'(Depth);
    end else if (blank_q != '0) begin
      blank_q <= blank_q - 1'b1;
    end
  end

  assign valid_o = pick_valid_q && (blank_q == '0);
  assign level_o = pick_level_q;
  assign link_o  = pick_link_q;

endmodule
