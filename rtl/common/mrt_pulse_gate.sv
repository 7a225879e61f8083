// Pulse gate

module mrt_pulse_gate (
    input  logic pulse_i,
    input  logic eop_i,
    input  logic armed_i,
    output logic pwm_o
);

  // Keep as one cell: the end of pulse cuts PWM without a clock
  assign pwm_o = pulse_i & ~(eop_i & armed_i);

endmodule
