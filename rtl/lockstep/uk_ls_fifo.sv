// FIFO in flops with a registered head, so the head is read straight from a flop.
module uk_ls_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,  // at least 3, the head register included
    parameter int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             flush_i,      // empties the FIFO, a push in the same cycle is lost
    input logic             push_i,
    input logic [Width-1:0] push_data_i,
    input logic             pop_i,        // taken only with a valid head

    output logic                  head_valid_o,
    output logic [     Width-1:0] head_data_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  full_o
);

  localparam int unsigned BodyDepth = Depth - 1;
  localparam int unsigned IndexWidth = $clog2(BodyDepth);
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(BodyDepth - 1);

  // STATE
  logic                  head_valid_q;
  logic [     Width-1:0] head_data_q;
  logic [     Width-1:0] body_q         [BodyDepth];
  logic [IndexWidth-1:0] read_index_q;
  logic [IndexWidth-1:0] write_index_q;
  logic [CountWidth-1:0] count_q;

  // NEXT STATE
  logic                  pop;
  logic                  body_empty;
  logic                  head_load;
  logic                  head_from_push;
  logic                  body_push;
  logic                  body_pop;

  assign pop            = pop_i && head_valid_q;
  assign body_empty     = count_q == CountWidth'(head_valid_q);
  assign head_load      = !head_valid_q || pop;
  assign head_from_push = head_load && body_empty && push_i;
  assign body_push      = push_i && !head_from_push;
  assign body_pop       = head_load && !body_empty;

  // HEAD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (flush_i) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= body_pop || head_from_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!flush_i && body_pop) begin
      head_data_q <= body_q[read_index_q];
    end else if (!flush_i && head_from_push) begin
      head_data_q <= push_data_i;
    end
  end

  // BODY
  always_ff @(posedge clk_i) begin
    if (!flush_i && body_push) begin
      body_q[write_index_q] <= push_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q  <= '0;
      write_index_q <= '0;
      count_q       <= '0;
    end else if (flush_i) begin
      read_index_q  <= '0;
      write_index_q <= '0;
      count_q       <= '0;
    end else begin
      if (body_pop) begin
        read_index_q <= (read_index_q == LastIndex) ? '0 : read_index_q + 1'b1;
      end
      if (body_push) begin
        write_index_q <= (write_index_q == LastIndex) ? '0 : write_index_q + 1'b1;
      end
      if (push_i != pop) begin
        count_q <= push_i ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // OUTPUTS
  assign head_valid_o = head_valid_q;
  assign head_data_o  = head_data_q;
  assign count_o      = count_q;
  assign full_o       = count_q == CountWidth'(Depth);

endmodule
