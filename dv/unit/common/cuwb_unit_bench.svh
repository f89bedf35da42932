logic clk = 1'b0;
always #5 clk = ~clk;

scoreboard sb;
watchdog dog;

always @(posedge clk) begin
  if (dog != null) dog.tick();
end
