// Clock gate wrapper around the PDK's integrated clock gate cell
module br_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  // Enable latched while the clock is low
  reg en_latched;
  always @(*) begin
    if (!clk) en_latched = en | test_en;
  end
  assign gclk = clk & en_latched;
`endif

endmodule
