// Waits of both lanes at the append port, for tests that report them
module gtm_queue_sched_waits (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_act_wants,
    input logic i_act_append,
    input logic i_ret_wants,
    input logic i_ret_append,
    input logic i_slot,
    input logic i_slot_for_act
);

  // A wait counts the cycles in which its lane wanted the port and got no
  // append, up to the append that ends it
  int act_gap;
  int ret_gap;
  int act_worst;
  int ret_worst;
  longint act_appends;
  longint ret_appends;
  longint act_slots;
  longint ret_slots;

  task automatic clear();
    act_worst = 0;
    ret_worst = 0;
    act_appends = 0;
    ret_appends = 0;
    act_slots = 0;
    ret_slots = 0;
  endtask

  initial clear();

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_gap = 0;
      ret_gap = 0;
    end else begin
      if (i_act_append) begin
        act_appends++;
        if (act_gap > act_worst) act_worst = act_gap;
      end
      if (i_ret_append) begin
        ret_appends++;
        if (ret_gap > ret_worst) ret_worst = ret_gap;
      end
      act_gap = i_act_wants && !i_act_append ? act_gap + 1 : 0;
      ret_gap = i_ret_wants && !i_ret_append ? ret_gap + 1 : 0;
      if (i_slot && i_slot_for_act) act_slots++;
      if (i_slot && !i_slot_for_act) ret_slots++;
    end
  end

endmodule

bind gtm_queue_sched gtm_queue_sched_waits u_append_waits (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_act_wants   (u_act.act_wants),
    .i_act_append  (u_act.act_append),
    .i_ret_wants   (u_act.ret_wants),
    .i_ret_append  (u_act.ret_append),
    .i_slot        (append_slot),
    .i_slot_for_act(u_act.append_for_act_r)
);
