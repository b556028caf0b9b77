// Free value in every cycle, a black box that the proof script cuts to a free input.
module uk_free #(
    parameter int unsigned Width = 1
) (
    output logic [Width-1:0] value_o
);
endmodule
