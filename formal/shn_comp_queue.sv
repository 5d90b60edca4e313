// Reference queue
module shn_comp_queue #(
    parameter type T = logic,
    parameter int Depth = 2,
    localparam int CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  T                  data_i,
    input  logic              pop_i,
    output T     [ Depth-1:0] slot_o,
    output logic [CountW-1:0] count_o
);

  T [Depth-1:0] slot_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_kept;

  assign count_kept = count_q - CountW'(pop_i && count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_kept + CountW'(push_i && int'(count_kept) < Depth);
    end
  end

  // Shift out the head, then write behind the last kept entry
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (pop_i && i + 1 < Depth) slot_q[i] <= slot_q[i+1];
      if (push_i && i == int'(count_kept)) slot_q[i] <= data_i;
    end
  end

  assign slot_o  = slot_q;
  assign count_o = count_q;

endmodule
