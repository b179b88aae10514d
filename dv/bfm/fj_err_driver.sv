// =============================================================================
// fj_err_driver.sv : error intake line driver
// =============================================================================

module fj_err_driver (
    input  logic        clk,
    output logic [15:0] err_valid,
    output logic [31:0] err_class
);

  initial begin
    err_valid = 16'd0;
    err_class = 32'd0;
  end

  // Raise line for one cycle with its class
  task automatic pulse(input int line, input int cls);
    @(posedge clk);
    err_valid[line] <= 1'b1;
    err_class[2*line+:2] <= 2'(cls);
    @(posedge clk);
    err_valid[line] <= 1'b0;
  endtask

  task automatic pulse_two(input int line0, input int cls0, input int line1, input int cls1);
    @(posedge clk);
    err_valid[line0] <= 1'b1;
    err_class[2*line0+:2] <= 2'(cls0);
    err_valid[line1] <= 1'b1;
    err_class[2*line1+:2] <= 2'(cls1);
    @(posedge clk);
    err_valid[line0] <= 1'b0;
    err_valid[line1] <= 1'b0;
  endtask

  // Raise every line of the mask for one cycle, class of line k in classes[2k+1:2k]
  task automatic pulse_mask(input logic [15:0] mask, input logic [31:0] classes);
    @(posedge clk);
    err_valid <= mask;
    err_class <= classes;
    @(posedge clk);
    err_valid <= 16'd0;
  endtask

  task automatic hold(input int line, input int cls, input bit level);
    @(posedge clk);
    err_valid[line] <= level;
    err_class[2*line+:2] <= 2'(cls);
  endtask

endmodule
