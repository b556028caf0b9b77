// Box event record: the first event is kept until read, later ones are counted.
module uk_csr_event_record
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2,
    localparam int unsigned NumInputs = 2 * NumBoxes,  // box inputs per stage
    localparam int unsigned InputWidth = $clog2(NumInputs)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic [   LogPorts:0][NumBoxes-1:0][1:0] event_i,
    input  logic                                    read_clear_i,
    output logic [DataWidth-1:0]                    record_o
);

  localparam int unsigned NumLevels = LogPorts + 1;
  localparam int unsigned TreeDepth = InputWidth;
  localparam int unsigned PopWidth = InputWidth + 1;  // events of one stage, 0 to NumInputs
  localparam int unsigned LevelWidth = $clog2(NumLevels);
  localparam int unsigned TotalWidth = PopWidth + LevelWidth;  // events of every stage
  localparam int unsigned CountWidth = 4;
  localparam int unsigned SumWidth = 5;  // saturates at 16 events
  localparam logic [SumWidth-1:0] SumLimit = SumWidth'(16);

  // PER-STAGE ENCODE
  // The lowest box input of each stage is kept, with the stage's event count saturated.
  // Each count is an adder tree saturated once at its root, so the path from the input
  // port stays short enough for the slow corner.
  logic [NumLevels-1:0]                 level_any_q;
  logic [NumLevels-1:0][InputWidth-1:0] level_first_q;
  logic [NumLevels-1:0][  SumWidth-1:0] level_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_any_q   <= '0;
      level_first_q <= '0;
      level_count_q <= '0;
    end else begin
      for (int unsigned level = 0; level < NumLevels; level++) begin
        level_any_q[level]   <= |event_i[level];
        level_first_q[level] <= lowest_set(NumInputs'(event_i[level]));
        level_count_q[level] <= saturate_sum(TotalWidth'(population(NumInputs'(event_i[level]))));
      end
    end
  end

  // RECORD
  logic                  any_event;
  logic                  found;
  logic [StageWidth-1:0] first_stage;
  logic [InputWidth-1:0] first_input;
  logic [  SumWidth-1:0] event_total;

  always_comb begin
    any_event   = |level_any_q;
    found       = 1'b0;
    first_stage = '0;
    first_input = '0;
    for (int unsigned level = 0; level < NumLevels; level++) begin
      if (level_any_q[level] && !found) begin
        first_stage = StageWidth'(level);
        first_input = level_first_q[level];
      end
      found = found || level_any_q[level];
    end
    event_total = saturate_sum(level_sum(level_count_q));
  end

  logic                  record_valid_q;
  logic [StageWidth-1:0] record_stage_q;
  logic [InputWidth-1:0] record_input_q;
  logic [CountWidth-1:0] record_count_q;  // events after the first, saturating
  logic                  base_valid;

  // A read clears the record in the same edge that takes a new event, so the event is
  // recorded as the first of a fresh record and never lost.
  assign base_valid = record_valid_q && !read_clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_stage_q <= '0;
      record_input_q <= '0;
      record_count_q <= '0;
    end else if (any_event || read_clear_i) begin
      record_valid_q <= base_valid || any_event;
      if (any_event && !base_valid) begin
        record_stage_q <= first_stage;
        record_input_q <= first_input;
        record_count_q <= saturate_count(event_total - 1'b1);
      end else if (any_event) begin
        record_count_q <= saturate_count(SumWidth'(record_count_q) + event_total);
      end else begin
        record_count_q <= '0;
      end
    end
  end

  always_comb begin
    record_o = '0;
    if (record_valid_q) begin
      record_o[31]              = 1'b1;
      record_o[16+:StageWidth]  = record_stage_q;
      record_o[8+:InputWidth-1] = record_input_q[InputWidth-1:1];
      record_o[4]               = record_input_q[0];
      record_o[CountWidth-1:0]  = record_count_q;
    end
  end

  // FUNCTIONS
  function automatic logic [InputWidth-1:0] lowest_set(input logic [NumInputs-1:0] bits);
    logic [InputWidth-1:0] index;
    logic found_bit;
    index = '0;
    found_bit = 1'b0;
    for (int unsigned position = 0; position < NumInputs; position++) begin
      if (bits[position] && !found_bit) begin
        index = InputWidth'(position);
      end
      found_bit = found_bit || bits[position];
    end
    return index;
  endfunction

  function automatic logic [PopWidth-1:0] population(input logic [NumInputs-1:0] bits);
    logic [TreeDepth:0][NumInputs-1:0][PopWidth-1:0] node;
    node = '0;
    for (int unsigned position = 0; position < NumInputs; position++) begin
      node[0][position] = PopWidth'(bits[position]);
    end
    for (int unsigned depth = 1; depth <= TreeDepth; depth++) begin
      for (int unsigned position = 0; position < (NumInputs >> depth); position++) begin
        node[depth][position] = node[depth-1][2*position] + node[depth-1][2*position+1];
      end
    end
    return node[TreeDepth][0];
  endfunction

  function automatic logic [TotalWidth-1:0] level_sum(
      input logic [NumLevels-1:0][SumWidth-1:0] counts);
    logic [TotalWidth-1:0] total;
    total = '0;
    for (int unsigned level = 0; level < NumLevels; level++) begin
      total = total + TotalWidth'(counts[level]);
    end
    return total;
  endfunction

  function automatic logic [SumWidth-1:0] saturate_sum(input logic [TotalWidth-1:0] value);
    return (value > TotalWidth'(SumLimit)) ? SumLimit : value[SumWidth-1:0];
  endfunction

  function automatic logic [CountWidth-1:0] saturate_count(input logic [SumWidth-1:0] value);
    return (value > 5'd15) ? 4'hF : value[CountWidth-1:0];
  endfunction

endmodule
