// =============================================================================
// fj_apb_driver.sv : APB4 requester tasks
// =============================================================================

module fj_apb_driver (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  int last_waits;
  bit last_err;
  int timeout = 64;
  int errors;
  bit busy;

  initial begin
    busy = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    errors = 0;
  end

  task automatic access (input bit is_write, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;

    // Background monitors share the bus with the test body
    while (busy) @(posedge clk);
    busy = 1;
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= is_write;
    paddr <= addr;
    pwdata <= is_write ? data : 32'd0;
    pstrb <= is_write ? strb : 4'd0;
    pprot <= 3'b010;
    @(posedge clk);
    penable <= 1;
    waits = 0;
    @(posedge clk);
    while (!pready) begin
      waits++;
      if (waits > timeout) begin
        errors++;
        $display("APB: no PREADY at %h", addr);
        break;
      end
      @(posedge clk);
    end
    rdata = prdata;
    err = pslverr;
    last_waits = waits;
    last_err = err;
    psel <= 0;
    penable <= 0;
    pwrite <= 0;
    busy = 0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    access (1, addr, data, 4'hF, unused, err);
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb);
    logic [31:0] unused;
    bit err;
    access (1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    access (0, addr, 32'd0, 4'h0, data, err);
  endtask

endmodule
