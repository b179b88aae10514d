// =============================================================================
// fj_hold_check.sv : valid and payload hold check on one channel
// =============================================================================

`timescale 1ns / 1ps

module fj_hold_check #(
    parameter string NAME = "channel",
    parameter int    W    = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         valid,
    input logic         ready,
    input logic [W-1:0] payload
);

  int           errors;
  int           holds;
  bit           waiting;
  logic [W-1:0] held;

  initial begin
    errors  = 0;
    holds   = 0;
    waiting = 0;
  end

  // A presented transfer keeps its valid and payload until it is taken. A
  // reset drops it, so a wait that spans a reset is not checked.
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 0;
    end else begin
      if (valid !== 1'b0 && valid !== 1'b1) begin
        errors <= errors + 1;
        if (errors < 4) $display("%m: %s valid is %b out of reset", NAME, valid);
      end
      if (waiting) begin
        holds <= holds + 1;
        if (valid !== 1'b1) begin
          errors <= errors + 1;
          if (errors < 4) $display("%m: %s valid dropped before ready", NAME);
        end else if (payload !== held) begin
          errors <= errors + 1;
          if (errors < 4) $display("%m: %s payload changed before ready: %h to %h", NAME, held, payload);
        end
      end
      waiting <= (valid === 1'b1) && (ready !== 1'b1);
      held    <= payload;
    end
  end

endmodule
