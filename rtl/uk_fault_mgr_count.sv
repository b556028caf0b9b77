// Leaky error counters with a threshold, one per link of a group.
module uk_fault_mgr_count
  import uk_pkg::*;
#(
    parameter int unsigned NumLinks = 64,
    parameter bit          Sticky   = 1'b1  // keep the flag until cleared
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [      NumLinks-1:0] event_i,
    input logic                      leak_i,
    input logic [ThresholdWidth-1:0] threshold_i,  // 0 turns the flags off
    input logic [      NumLinks-1:0] clear_i,
    // Only a sticky flag can be set from outside.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      NumLinks-1:0] set_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [NumLinks-1:0] over_o
);

  logic [NumLinks-1:0][ThresholdWidth-1:0] count_q;
  logic [NumLinks-1:0]                     flag_q;

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    logic [ThresholdWidth-1:0] count_d;
    logic                      count_enable;
    logic                      reached;

    // COUNT
    // An event in a leak cycle cancels the leak. The count stops at the threshold.
    always_comb begin
      count_d = count_q[link];
      if (clear_i[link]) begin
        count_d = '0;
      end else if (event_i[link] && !leak_i) begin
        if (count_q[link] < threshold_i) begin
          count_d = count_q[link] + 1'b1;
        end
      end else if (leak_i && !event_i[link] && (count_q[link] != '0)) begin
        count_d = count_q[link] - 1'b1;
      end
    end

    assign count_enable = clear_i[link] || event_i[link] || leak_i;
    assign reached = (threshold_i != '0) && (count_d >= threshold_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[link] <= '0;
      end else if (count_enable) begin
        count_q[link] <= count_d;
      end
    end

    // FLAG
    if (Sticky) begin : g_sticky
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          flag_q[link] <= 1'b0;
        end else if (clear_i[link]) begin
          flag_q[link] <= 1'b0;
        end else if (set_i[link] || (count_enable && reached)) begin
          flag_q[link] <= 1'b1;
        end
      end
    end else begin : g_level
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          flag_q[link] <= 1'b0;
        end else begin
          flag_q[link] <= reached;
        end
      end
    end
  end

  assign over_o = flag_q;

endmodule
