  localparam int unsigned HALF_PERIOD = 1250;
  localparam int unsigned SAMPLE_DELAY = 625;

  logic clk;

  initial begin
    clk = 1'b0;
    forever begin
      #(HALF_PERIOD) clk = ~clk;
    end
  end
