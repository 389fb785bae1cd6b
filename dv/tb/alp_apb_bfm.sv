// APB bus-functional model

module alp_apb_bfm #(
    parameter string NAME = "apb",
    parameter int MAX_WAIT = 16
) (
    input  wire         clk,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    input  wire  [31:0] prdata,
    input  wire         pready,
    input  wire         pslverr
);

  int errors;
  int accesses;
  int last_waits;
  bit log_writes;
  longint cycle;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    errors = 0;
    accesses = 0;
    log_writes = 1'b0;
    cycle = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Run one transfer from the next rising edge
  task automatic transfer(input logic [11:0] address, input logic write, input logic [31:0] data,
                          output logic [31:0] read_data, output logic error, output bit completed);
    int waits;
    @(posedge clk);
    paddr <= address;
    pwrite <= write;
    pwdata <= write ? data : 32'($urandom);
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    completed = 1'b0;
    do begin
      @(posedge clk);
      if (pready) begin
        completed = 1'b1;
      end else begin
        waits++;
      end
    end while (!completed && waits < MAX_WAIT);
    read_data = prdata;
    error = pslverr;
    last_waits = waits;
    psel <= 1'b0;
    penable <= 1'b0;
    accesses++;
    if (!completed) begin
      $display("FAIL: %s access to 0x%03x got no PREADY in %0d clocks", NAME, address, MAX_WAIT);
      errors++;
    end
    if (write && log_writes) begin
      $display("%s: cycle %0d write 0x%03x = 0x%08x%s", NAME, cycle, address, data,
               error ? " (PSLVERR)" : "");
    end
  endtask

  // Write and return the error response
  task automatic write(input logic [11:0] address, input logic [31:0] data, output logic error);
    logic [31:0] unused;
    bit completed;
    transfer(address, 1'b1, data, unused, error, completed);
  endtask

  // Read and return the data and error response
  task automatic read(input logic [11:0] address, output logic [31:0] data, output logic error);
    bit completed;
    transfer(address, 1'b0, 32'h0, data, error, completed);
  endtask

  // Write and check the error response
  task automatic write_expect(input logic [11:0] address, input logic [31:0] data,
                              input logic expect_error);
    logic error;
    write(address, data, error);
    if (error !== expect_error) begin
      $display("FAIL: %s write 0x%03x = 0x%08x answered PSLVERR %0d, expected %0d", NAME, address,
               data, error, expect_error);
      errors++;
    end
  endtask

  // Read and check masked data and the error response
  task automatic read_expect(input logic [11:0] address, input logic [31:0] expected,
                             input logic [31:0] mask, input logic expect_error);
    logic [31:0] data;
    logic error;
    read(address, data, error);
    if (error !== expect_error) begin
      $display("FAIL: %s read 0x%03x answered PSLVERR %0d, expected %0d", NAME, address, error,
               expect_error);
      errors++;
    end
    if ((data & mask) !== (expected & mask)) begin
      $display("FAIL: %s read 0x%03x = 0x%08x, expected 0x%08x under mask 0x%08x", NAME, address,
               data, expected, mask);
      errors++;
    end
  endtask

  // Write with no check
  task automatic write_ok(input logic [11:0] address, input logic [31:0] data);
    write_expect(address, data, 1'b0);
  endtask

  // Read with no data check
  task automatic read_ok(input logic [11:0] address, output logic [31:0] data);
    logic error;
    read(address, data, error);
    if (error) begin
      $display("FAIL: %s read 0x%03x answered PSLVERR", NAME, address);
      errors++;
    end
  endtask

  // Idle for a number of clocks
  task automatic idle(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Wait out the access phase that has begun and return its response
  task automatic finish_access(input logic [11:0] address, output logic error, output int waits);
    bit completed;
    waits = 0;
    completed = 1'b0;
    do begin
      @(posedge clk);
      if (pready) begin
        completed = 1'b1;
      end else begin
        waits++;
      end
    end while (!completed && waits < MAX_WAIT);
    error = pslverr;
    accesses++;
    if (!completed) begin
      $display("FAIL: %s access to 0x%03x got no PREADY in %0d clocks", NAME, address, MAX_WAIT);
      errors++;
    end
  endtask

  // Write one address twice, the second setup phase gap clocks after the first access phase ends
  // (gap 0 is back to back), and count the wait states of both
  task automatic write_pair(input logic [11:0] address, input logic [31:0] first, input logic [31:0] second,
                            input int gap, output logic first_error, output logic second_error,
                            output int waits);
    int second_waits;
    @(posedge clk);
    paddr <= address;
    pwrite <= 1'b1;
    pwdata <= first;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    finish_access(address, first_error, waits);

    // Drop the select only for a gap
    if (gap > 0) begin
      psel <= 1'b0;
      penable <= 1'b0;
      repeat (gap) @(posedge clk);
    end
    pwdata <= second;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    finish_access(address, second_error, second_waits);
    waits += second_waits;
    psel <= 1'b0;
    penable <= 1'b0;
    if (log_writes) begin
      $display("%s: cycle %0d write pair 0x%03x = 0x%08x, 0x%08x", NAME, cycle, address, first, second);
    end
  endtask

endmodule
