// ============================================================================
// dacl_counters_checker.sv : counter slot binding and update assertions
// ============================================================================

module dacl_counters_checker
  import dacl_pkg::*;
#(
    parameter int unsigned CounterWords = 3137,
    parameter int unsigned CounterAddrW = 12
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pipe_en,
    input logic                    take,
    input logic                    maint_p20,
    input logic                    hit_p20,
    input logic                    write_en,
    input logic                    init_active_q,
    input logic [CounterAddrW-1:0] write_addr_p23,
    input logic                    counter_top_init_done,
    input logic                    rsp_valid,
    input logic                    hit_write,
    input logic [   PktCountW-1:0] hit_packets,
    input logic [   PktCountW-1:0] base_packets,
    input logic                    base_poisoned
);

  // Properties start one cycle after reset, where $past is defined. Gating
  // on this flop instead of disable iff keeps rst_n an asynchronous net. The
  // initial value covers a clock edge seen at time zero before any reset.
  logic past_valid_q;

  initial begin
    past_valid_q = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Slot binding
  // ==========================================================================

  assert_take_slot :
  assert property (@(posedge clk)
    past_valid_q && take |-> pipe_en && maint_p20 && !hit_p20 && !init_active_q);

  assert_write_range :
  assert property (@(posedge clk) past_valid_q && write_en |-> 32'(write_addr_p23) < CounterWords);

  assert_no_write_in_init :
  assert property (@(posedge clk) past_valid_q && init_active_q |-> !write_en);

  assert_init_done_held :
  assert property (@(posedge clk)
    past_valid_q && counter_top_init_done |=> !past_valid_q || counter_top_init_done);

  assert_rsp_after_take :
  assert property (@(posedge clk) past_valid_q && rsp_valid |-> !init_active_q);

  // ==========================================================================
  // Saturation
  // ==========================================================================

  assert_packets_no_wrap :
  assert property (@(posedge clk)
    past_valid_q && hit_write && !base_poisoned |->
      hit_packets == '1 || hit_packets == base_packets + PktCountW'(1));

  assert_packets_stick :
  assert property (@(posedge clk)
    past_valid_q && hit_write && !base_poisoned && base_packets == '1 |-> hit_packets == '1);

endmodule

bind dacl_counters dacl_counters_checker #(
    .CounterWords(CounterWords),
    .CounterAddrW(CounterAddrW)
) u_counters_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_en              (pipe_en),
    .take                 (take),
    .maint_p20            (maint_p20),
    .hit_p20              (hit_p20),
    .write_en             (write_en),
    .init_active_q        (init_active_q),
    .write_addr_p23       (write_addr_p23),
    .counter_top_init_done(counter_top_init_done),
    .rsp_valid            (counter_engine_rsp.valid),
    .hit_write            (update_p22 && op_p22 == CNT_HIT),
    .hit_packets          (hit_column.packets),
    .base_packets         (base_p22[column_p22].packets),
    .base_poisoned        (poisoned_p22[column_p22])
);
