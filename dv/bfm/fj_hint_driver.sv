// =============================================================================
// fj_hint_driver.sv : ownership hint source
// =============================================================================

module fj_hint_driver (
    input  logic        clk,
    input  logic        rst_n,
    output logic        hint_valid,
    input  logic        hint_ready,
    output logic [35:0] hint_addr
);

  localparam int DEPTH = 256;

  logic [35:0] queue[DEPTH];
  int head, tail, count;
  int accepted;
  bit keep_in_reset;

  initial begin
    head = 0;
    tail = 0;
    count = 0;
    accepted = 0;
    keep_in_reset = 0;
  end

  task automatic push(input logic [35:0] addr);
    while (count >= DEPTH - 1) @(posedge clk);
    queue[tail] = addr;
    tail = (tail + 1) % DEPTH;
    count++;
  endtask

  task automatic wait_idle();
    while (count != 0 || hint_valid) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst_n && keep_in_reset) begin
      hint_valid <= count > 0;
      hint_addr  <= queue[head];
    end else if (!rst_n) begin
      hint_valid <= 0;
      head  = tail;
      count = 0;
    end else begin
      if (hint_valid && hint_ready) begin
        accepted++;
        head = (head + 1) % DEPTH;
        count--;
      end
      if (!(hint_valid && !hint_ready)) begin
        hint_valid <= count > 0;
        hint_addr  <= queue[head];
      end
    end
  end

endmodule
