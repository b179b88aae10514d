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

  typedef enum logic [1:0] {
    IDLE,
    SETUP,
    ACCESS
  } phase_e;

  int             last_waits;
  bit             last_err;
  int             timeout = 64;
  int             errors;
  bit             busy;

  // Request to the sequencer
  bit             request;
  realtime        request_time;
  bit             request_write;
  logic    [11:0] request_addr;
  logic    [31:0] request_data;
  logic    [ 3:0] request_strb;

  phase_e         phase;
  int             phase_waits;

  initial begin
    busy = 0;
    request = 0;
    request_time = 0;
    phase = IDLE;
    phase_waits = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    errors = 0;
  end

  // ---------------------------------------------------------------------------
  // Bus sequencer
  // ---------------------------------------------------------------------------
  // Only this process drives the pins with nonblocking assignments. The tasks
  // are expanded at every call site, and each nonblocking assignment there
  // would cost the Verilator model a flag checked on every clock.
  always @(posedge clk) begin
    case (phase)
      IDLE: begin
        // Leave a request posted at this edge for the next one, which is the
        // edge the task waits for
        if (request && $realtime != request_time) begin
          request = 0;
          psel <= 1;
          penable <= 0;
          pwrite <= request_write;
          paddr <= request_addr;
          pwdata <= request_write ? request_data : 32'd0;
          pstrb <= request_write ? request_strb : 4'd0;
          pprot <= 3'b010;
          phase = SETUP;
        end
      end

      SETUP: begin
        penable <= 1;
        phase_waits = 0;
        phase = ACCESS;
      end

      default: begin
        if (!pready) phase_waits++;
        if (pready || phase_waits > timeout) begin
          psel <= 0;
          penable <= 0;
          pwrite <= 0;
          phase = IDLE;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Tasks
  // ---------------------------------------------------------------------------
  // The task samples PREADY itself at the same edges as the sequencer rather
  // than waiting for a flag from it. The order of the two processes within an
  // edge is not defined, and the caller must resume at the closing edge.
  task automatic access (input bit is_write, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;

    // Background monitors share the bus with the test body
    while (busy) @(posedge clk);
    busy = 1;

    // Post request
    request_write = is_write;
    request_addr = addr;
    request_data = data;
    request_strb = strb;
    request_time = $realtime;
    request = 1;

    // Setup and access phases
    @(posedge clk);
    @(posedge clk);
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
