// =============================================================================
// thb_credit_cnt_chk.sv
// Bound checker for thb_credit_cnt
// =============================================================================

module thb_credit_cnt_chk #(
    parameter int MAX     = 4,
    parameter int COUNT_W = $clog2(MAX + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               consume,
    input logic               credit_return,
    input logic [COUNT_W-1:0] count,
    input logic               available
);

  // Credits held by the sender, taken less returned
  int outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(consume) - int'(credit_return);
    end
  end

  a_count_balance :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) + outstanding == MAX);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= MAX);

  a_available :
  assert property (@(posedge clk) disable iff (!rst_n) available == (count != '0));

  a_no_consume_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> available);

  a_no_return_above_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      (credit_return && !consume) |-> (32'(count) < MAX));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (count == $past(
      count
  ) - COUNT_W'($past(
      consume
  )) + COUNT_W'($past(
      credit_return
  ))));

endmodule

bind thb_credit_cnt thb_credit_cnt_chk #(
    .MAX    (MAX),
    .COUNT_W(COUNT_W)
) u_thb_credit_cnt_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .consume      (consume),
    .credit_return(credit_return),
    .count        (count),
    .available    (available)
);
