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
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (NumInputs + GroupSize - 1) / GroupSize;
  localparam int unsigned CountWidth = 4;
  localparam int unsigned SumWidth = 5;  // saturates at 16 events
  localparam logic [SumWidth-1:0] SumLimit = SumWidth'(16);

  // PER-STAGE ENCODE
  // The lowest box input of each stage is kept, with the stage's event count saturated.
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
        level_count_q[level] <= saturating_count(NumInputs'(event_i[level]));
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
    event_total = '0;
    for (int unsigned level = 0; level < NumLevels; level++) begin
      event_total = saturating_add(event_total, level_count_q[level]);
    end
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

  // Counted in groups of eight and then summed, to keep the adder chain short.
  function automatic logic [SumWidth-1:0] saturating_count(input logic [NumInputs-1:0] bits);
    logic [SumWidth-1:0] total;
    logic [3:0] group_sum;
    total = '0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      group_sum = '0;
      for (int unsigned offset = 0; offset < GroupSize; offset++) begin
        if (group * GroupSize + offset < NumInputs) begin
          group_sum = group_sum + 4'(bits[group*GroupSize+offset]);
        end
      end
      total = saturating_add(total, SumWidth'(group_sum));
    end
    return total;
  endfunction

  function automatic logic [SumWidth-1:0] saturating_add(input logic [SumWidth-1:0] first,
                                                         input logic [SumWidth-1:0] second);
    logic [SumWidth:0] sum;
    sum = {1'b0, first} + {1'b0, second};
    return (sum > {1'b0, SumLimit}) ? SumLimit : sum[SumWidth-1:0];
  endfunction

  function automatic logic [CountWidth-1:0] saturate_count(input logic [SumWidth-1:0] value);
    return (value > 5'd15) ? 4'hF : value[CountWidth-1:0];
  endfunction

endmodule
