// Integrated clock gate, formal model

// Pass the clock through. The proofs treat every register as clocked in every
// step, and every gated register also holds its own enable, so the gate changes
// no value that the proofs see.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  assign GCLK = CLK;

endmodule
