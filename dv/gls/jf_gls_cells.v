// ============================================================================
// jf_gls_cells.v : ASAP7 flip-flop models for Verilator
// ============================================================================

// The set/reset flip-flop table of the platform's models is evaluated there
// without non-blocking semantics, so a register chain shifts through in one
// clock. These models take the place of the platform's sequential cells in
// the Verilator build, with the functions of the Liberty file. Icarus keeps
// the platform's cells.

// ============================================================================
// Flip-flop, no reset
// ============================================================================

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

// ============================================================================
// Flip-flop, asynchronous set and reset, inverted output
// ============================================================================

// The Liberty state is QN, which RESETN low drives to 1 and SETN low to 0,
// with SETN winning when both are low. The release of one while the other
// is still low is not modeled, because synthesis drives one of the two from
// rst_n and ties the other high.
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule
