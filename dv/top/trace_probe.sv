// Small design with known register activity, used to test the activity trace
module trace_probe (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [15:0] data_i,
    output logic [15:0] sum_o
);

  logic [31:0] count_q;
  logic [99:0] shift_q;
  logic [15:0] bank_q  [4];
  logic [15:0] sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      shift_q <= '0;
    end else begin
      count_q <= count_q + 32'd1;
      shift_q <= {shift_q[83:0], data_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < 4; i++) bank_q[i] <= '0;
    end else begin
      bank_q[count_q[1:0]] <= data_i;
    end
  end

  assign sum   = bank_q[0] + bank_q[1] + bank_q[2] + bank_q[3];
  assign sum_o = sum;

endmodule
