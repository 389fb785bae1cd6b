// APB protocol checker

module alp_apb_check #(
    parameter int MAX_WAIT = 16
) (
    input wire        clk,
    input wire        apb_rst_n,
    input wire [11:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire        pready,
    input wire        pslverr
);

  int wait_count;
  bit transfer_done;

  // Requester rules
  property enable_needs_select;
    @(posedge clk) disable iff (!apb_rst_n) penable |-> psel;
  endproperty

  property setup_then_access;
    @(posedge clk) disable iff (!apb_rst_n) psel && !penable |=> psel && penable;
  endproperty

  property setup_holds_request;
    @(posedge clk) disable iff (!apb_rst_n) psel && !penable |=> $stable(
        paddr
    ) && $stable(
        pwrite
    ) && (!pwrite || $stable(
        pwdata
    ));
  endproperty

  property wait_holds_request;
    @(posedge clk) disable iff (!apb_rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && (!pwrite || $stable(
        pwdata
    ));
  endproperty

  property access_ends_after_ready;
    @(posedge clk) disable iff (!apb_rst_n) psel && penable && pready |=> !penable;
  endproperty

  // Completer rules
  property ready_low_in_reset;
    @(posedge clk) !apb_rst_n |=> !pready;
  endproperty

  property decided_setup_has_no_wait;
    @(posedge clk) disable iff (!apb_rst_n) psel && !penable ##1 apb_rst_n |-> pready;
  endproperty

  property error_only_with_ready;
    @(posedge clk) disable iff (!apb_rst_n) pslverr && psel && penable |-> pready;
  endproperty

  assert property (enable_needs_select)
  else $error("apb_check: PENABLE without PSEL");
  assert property (setup_then_access)
  else $error("apb_check: setup phase not followed by an access phase");
  assert property (setup_holds_request)
  else $error("apb_check: address, direction or write data changed after the setup phase");
  assert property (wait_holds_request)
  else $error("apb_check: request changed during a wait state");
  assert property (access_ends_after_ready)
  else $error("apb_check: PENABLE still high after the completing clock");
  assert property (ready_low_in_reset)
  else $error("apb_check: PREADY high in APB reset");
  assert property (decided_setup_has_no_wait)
  else $error("apb_check: a decided access phase was not completed at once");
  assert property (error_only_with_ready)
  else $error("apb_check: PSLVERR without PREADY");

  // Bound the wait states of one access
  always @(posedge clk) begin
    if (!apb_rst_n || !(psel && penable) || pready) begin
      wait_count <= 0;
    end else begin
      wait_count <= wait_count + 1;
      assert (wait_count < MAX_WAIT)
      else $error("apb_check: access waited %0d clocks", wait_count);
    end
  end

  // Cover the interesting completions
  cover property (@(posedge clk) psel && penable && pready && pslverr);
  cover property (@(posedge clk) psel && penable && !pready);
  cover property (@(posedge clk) $rose(apb_rst_n) ##0 psel && !penable);

endmodule
