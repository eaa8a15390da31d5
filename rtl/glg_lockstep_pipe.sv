module glg_lockstep_pipe #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 2
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] in_value,
    output logic [WIDTH-1:0] out_value
);

  // no reset: the comparator is off until the pipe holds values from after reset
  logic [DEPTH-1:0][WIDTH-1:0] stage;

  always_ff @(posedge clk) begin
    stage[0] <= in_value;
    for (int i = 1; i < DEPTH; i++) begin
      stage[i] <= stage[i-1];
    end
  end

  assign out_value = stage[DEPTH-1];

endmodule
