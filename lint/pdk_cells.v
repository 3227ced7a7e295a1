// Port declarations of the PDK cells the design instantiates, read as black
// boxes by the elaboration check
module ICGx1_ASAP7_75t_R (
    input  wire CLK,
    input  wire ENA,
    input  wire SE,
    output wire GCLK
);
endmodule
