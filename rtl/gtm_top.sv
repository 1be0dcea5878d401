// Gunma-TM traffic manager top level
module gtm_top
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int NUM_CELLS = 16384,
    parameter int TIME_W = 32,
    parameter bit PFC_EN = 1'b1,
    parameter bit WRED_EN = 1'b1,
    parameter bit MCAST_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ingress stream
    input  logic               i_s_tvalid,
    output logic               o_s_tready,
    input  logic [ DATA_W-1:0] i_s_tdata,
    input  logic [ KEEP_W-1:0] i_s_tkeep,
    input  logic               i_s_tlast,
    input  logic [TUSER_W-1:0] i_s_tuser,

    // Egress stream
    output logic                 o_m_tvalid,
    output logic [   PORT_W-1:0] o_m_tdest,
    output logic [   DATA_W-1:0] o_m_tdata,
    output logic [   KEEP_W-1:0] o_m_tkeep,
    output logic                 o_m_tlast,
    input  logic [NUM_PORTS-1:0] i_m_tready,

    // Priority flow control
    input  logic [NUM_PORTS-1:0]                                i_pfc_rx_valid,
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]               i_pfc_rx_enable,
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][QUANTA_W-1:0] i_pfc_rx_quanta,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]               o_pfc_xoff,

    // Register access
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // Occupancy events
    output logic     o_occ_adm_valid,
    output occ_adm_t o_occ_adm,
    output logic     o_occ_rel_valid,
    output occ_rel_t o_occ_rel
);

  // Pause state and shaper eligibility
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause;
  logic [NUM_NODES-1:0] cir_ok;
  logic [NUM_NODES-1:0] eir_ok;
  logic [NUM_PORTS-1:0] port_ok;

  // Configuration and control
  cfg_t cfg;
  logic init_done;
  logic adm_init_done;
  logic cb_init_done;
  logic qm_init_done;
  logic sched_init_done;
  logic egr_init_done;
  logic stats_init_done;
  events_t ingress_events;
  cell_cnt_t free_cells;

  logic qcfg_adm_valid;
  qcfg_t qcfg_adm;
  logic qcfg_adm_ready;
  logic qcfg_sched_valid;
  qcfg_t qcfg_sched;
  logic qcfg_sched_ready;
  logic barrier_valid;
  enq_t barrier;
  logic barrier_ready;
  logic flush_finished;
  logic move_done;
  logic shaper_cfg_valid;
  shaper_cfg_t shaper_cfg;
  logic shaper_cfg_ready;
  logic [NUM_WINDOWS-1:0] win_valid;
  win_req_t win_req;
  logic [NUM_WINDOWS-1:0] win_ready;
  win_rsp_t [NUM_WINDOWS-1:0] win_rsp;

  assign init_done = adm_init_done & cb_init_done & qm_init_done & sched_init_done & egr_init_done
      & stats_init_done;

  gtm_csr #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_CELLS(NUM_CELLS),
      .PFC_EN(PFC_EN),
      .WRED_EN(WRED_EN),
      .MCAST_EN(MCAST_EN)
  ) u_csr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_prdata(o_prdata),
      .o_pready(o_pready),
      .o_pslverr(o_pslverr),
      .o_irq(o_irq),
      .o_cfg(cfg),
      .i_init_done(init_done),
      .i_events(ingress_events),
      .i_free_cells(free_cells),
      .o_qcfg_adm_valid(qcfg_adm_valid),
      .o_qcfg_adm(qcfg_adm),
      .i_qcfg_adm_ready(qcfg_adm_ready),
      .o_qcfg_sched_valid(qcfg_sched_valid),
      .o_qcfg_sched(qcfg_sched),
      .i_qcfg_sched_ready(qcfg_sched_ready),
      .o_barrier_valid(barrier_valid),
      .o_barrier(barrier),
      .i_barrier_ready(barrier_ready),
      .i_barrier_done(flush_finished || move_done),
      .o_shaper_cfg_valid(shaper_cfg_valid),
      .o_shaper_cfg(shaper_cfg),
      .i_shaper_cfg_ready(shaper_cfg_ready),
      .o_win_valid(win_valid),
      .o_win_req(win_req),
      .i_win_ready(win_ready),
      .i_win_rsp(win_rsp)
  );

  // Class and port shapers
  logic  charge_valid;
  node_t charge_node;
  len_t  charge_len;
  logic  charge_committed;

  // Queue bucket settings and the cycle counter, for the decision pipeline
  logic               queue_shape_valid;
  queue_shape_t       queue_shape;
  logic  [TIME_W-1:0] shaper_time;
  logic               queue_shape_ready;

  gtm_shaper #(
      .TIME_W(TIME_W)
  ) u_shaper (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(cfg),
      .i_set_valid(shaper_cfg_valid),
      .i_set(shaper_cfg),
      .o_set_ready(shaper_cfg_ready),
      .o_queue_set_valid(queue_shape_valid),
      .o_queue_set(queue_shape),
      .i_queue_set_ready(queue_shape_ready),
      .o_time(shaper_time),
      .i_charge_valid(charge_valid),
      .i_charge_node(charge_node),
      .i_charge_len(charge_len),
      .i_charge_committed(charge_committed),
      .i_win_valid(win_valid[WIN_SHAPER]),
      .i_win_req(win_req),
      .o_win_ready(win_ready[WIN_SHAPER]),
      .o_win_rsp(win_rsp[WIN_SHAPER]),
      .o_cir_ok(cir_ok),
      .o_eir_ok(eir_ok),
      .o_port_ok(port_ok)
  );

  // Enqueue path
  logic adm_req_valid;
  adm_req_t adm_req;
  logic adm_req_unset;
  logic adm_req_ready;
  logic occ_adm_unset;
  logic pkt_req_valid;
  adm_req_t pkt_req;
  logic pkt_req_ready;
  logic copy_valid;
  copy_t copy;
  logic copy_room;
  logic issue_valid;
  copy_issue_t issue;
  logic issue_ready;
  logic rel_ingress_valid;
  rel_t rel_ingress;
  logic rel_ingress_ready;
  logic rel_refs_valid;
  rel_t rel_refs;
  logic rel_refs_ready;
  logic done_egr_valid;
  copy_done_t done_egr;
  logic egr_hold;
  logic flush_done_valid;
  copy_done_t flush_done;
  logic flush_done_ready;
  logic adm_verdict_valid;
  adm_verdict_t adm_verdict;
  logic cw_valid;
  cell_wr_t cw;
  logic cw_ready;
  cell_t cw_cell;
  logic chain_valid;
  chain_t chain;
  logic chain_ready;
  logic rel_aux_valid;
  rel_t rel_aux;
  logic rel_aux_ready;
  logic ingress_chain_valid;
  chain_t ingress_chain;
  logic ingress_chain_ready;
  logic flush_copy_valid;
  copy_done_t flush_copy;
  logic flush_copy_ready;

  logic flush_drop_valid;
  qid_t flush_drop_qid;
  logic flush_drop_ready;
  logic stats_adm_hold;
  logic adm_req_open;

  // The statistics can hold one request back to count a flush drop.
  assign adm_req_open = adm_req_ready && !stats_adm_hold;
  logic flush_chain_valid;
  chain_t flush_chain;
  logic flush_chain_ready;
  logic flush_rel_valid;
  rel_t flush_rel;
  logic flush_rel_ready;
  logic flush_egr_hold;
  logic flush_rel_first;
  logic enq_valid;
  enq_t enq;
  logic enq_ready;

  gtm_ingress #(
      .MCAST_EN(MCAST_EN)
  ) u_ingress (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(cfg),
      .i_init_done(init_done),
      .i_s_tvalid(i_s_tvalid),
      .o_s_tready(o_s_tready),
      .i_s_tdata(i_s_tdata),
      .i_s_tkeep(i_s_tkeep),
      .i_s_tlast(i_s_tlast),
      .i_s_tuser(i_s_tuser),
      .o_adm_req_valid(pkt_req_valid),
      .o_adm_req(pkt_req),
      .i_adm_req_ready(pkt_req_ready),
      .i_adm_verdict_valid(adm_verdict_valid),
      .i_adm_verdict(adm_verdict),
      .i_copy_valid(copy_valid),
      .i_copy(copy),
      .o_copy_room(copy_room),
      .o_issue_valid(issue_valid),
      .o_issue(issue),
      .i_issue_ready(issue_ready),
      .o_cw_valid(cw_valid),
      .o_cw(cw),
      .i_cw_ready(cw_ready),
      .i_cw_cell(cw_cell),
      .o_chain_valid(ingress_chain_valid),
      .o_chain(ingress_chain),
      .i_chain_ready(ingress_chain_ready),
      .o_rel_valid(rel_ingress_valid),
      .o_rel(rel_ingress),
      .i_rel_ready(rel_ingress_ready),
      .i_barrier_valid(barrier_valid),
      .i_barrier(barrier),
      .o_barrier_ready(barrier_ready),
      .o_enq_valid(enq_valid),
      .o_enq(enq),
      .i_enq_ready(enq_ready),
      .o_events(ingress_events)
  );

  // Multicast replication between the ingress requests and admission
  if (MCAST_EN) begin : g_mcast
    gtm_mcast u_mcast (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_pkt_valid      (pkt_req_valid),
        .i_pkt            (pkt_req),
        .o_pkt_ready      (pkt_req_ready),
        .o_adm_req_valid  (adm_req_valid),
        .o_adm_req        (adm_req),
        .o_adm_req_unset  (adm_req_unset),
        .i_adm_req_ready  (adm_req_open),
        .o_copy_valid     (copy_valid),
        .o_copy           (copy),
        .i_copy_room      (copy_room),
        .i_queue_win_valid(win_valid[WIN_MCAST_QUEUE]),
        .o_queue_win_ready(win_ready[WIN_MCAST_QUEUE]),
        .o_queue_win_rsp  (win_rsp[WIN_MCAST_QUEUE]),
        .i_group_win_valid(win_valid[WIN_GROUP]),
        .o_group_win_ready(win_ready[WIN_GROUP]),
        .o_group_win_rsp  (win_rsp[WIN_GROUP]),
        .i_win_req        (win_req)
    );
  end else begin : g_no_mcast
    logic unused_copy_room;

    assign adm_req_valid = pkt_req_valid;
    assign adm_req = pkt_req;
    assign adm_req_unset = 1'b0;
    assign pkt_req_ready = adm_req_open;
    assign copy_valid = 1'b0;
    assign copy = '0;
    assign unused_copy_room = copy_room;
    assign win_ready[WIN_MCAST_QUEUE] = win_valid[WIN_MCAST_QUEUE];
    assign win_rsp[WIN_MCAST_QUEUE] = '0;
    assign win_ready[WIN_GROUP] = win_valid[WIN_GROUP];
    assign win_rsp[WIN_GROUP] = '0;
  end

  // Releases besides the egress: malformed packets first, then the shared
  // shares of retired multicast packets, then flushed packets. A flushed
  // packet goes first in the slot that its hold of the egress has freed,
  // unless it is a multicast copy whose reference counts are busy.
  logic flush_first;
  logic flush_rel_slot;
  logic flush_pair_ready;

  assign flush_first = flush_rel_first && (!flush_copy_valid || flush_done_ready);
  assign rel_aux_valid = rel_ingress_valid || rel_refs_valid
      || (flush_rel_valid && (!flush_copy_valid || flush_done_ready));
  always_comb begin
    if (flush_first) begin
      rel_aux = flush_rel;
    end else if (rel_ingress_valid) begin
      rel_aux = rel_ingress;
    end else if (rel_refs_valid) begin
      rel_aux = rel_refs;
    end else begin
      rel_aux = flush_rel;
    end
  end
  assign rel_ingress_ready = rel_aux_ready && !flush_first;
  assign rel_refs_ready = rel_aux_ready && !rel_ingress_valid && !flush_first;
  assign flush_rel_slot = rel_aux_ready
      && (flush_first || (!rel_ingress_valid && !rel_refs_valid));

  // A flushed multicast copy hands its queue release to admission and its
  // done to the reference counts in one cycle. Neither takes the egress's
  // cycles, so the counts see copies done in the order their queue releases
  // are reported, and a shared release never overtakes the queue release of
  // the copy that retired its packet.
  assign flush_pair_ready = flush_rel_slot && flush_done_ready;
  assign flush_rel_ready = flush_copy_valid ? flush_pair_ready : flush_rel_slot;

  // Chains of malformed packets go ahead of those of a flush, and a flushed
  // multicast copy completes in the reference counts instead
  assign chain_valid = ingress_chain_valid || flush_chain_valid;
  assign chain = ingress_chain_valid ? ingress_chain : flush_chain;
  assign ingress_chain_ready = chain_ready;
  assign flush_chain_ready = chain_ready && !ingress_chain_valid;
  assign flush_done_valid = flush_copy_valid && flush_rel_slot;
  assign flush_done = flush_copy;
  assign flush_copy_ready = flush_pair_ready;

  logic rel_egr_valid;
  rel_t rel_egr;
  pg_occ_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] pg_occ;
  cell_cnt_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] pg_desc;


  gtm_admission #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_CELLS(NUM_CELLS),
      .WRED_EN(WRED_EN)
  ) u_admission (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(cfg),
      .i_req_valid(adm_req_valid && !stats_adm_hold),
      .i_req(adm_req),
      .i_req_unset(adm_req_unset),
      .o_req_ready(adm_req_ready),
      .o_verdict_valid(adm_verdict_valid),
      .o_verdict(adm_verdict),
      .i_rel_egr_valid(rel_egr_valid),
      .i_rel_egr(rel_egr),
      .i_rel_aux_valid(rel_aux_valid),
      .i_rel_aux(rel_aux),
      .o_rel_aux_ready(rel_aux_ready),
      .i_qcfg_valid(qcfg_adm_valid),
      .i_qcfg(qcfg_adm),
      .o_qcfg_ready(qcfg_adm_ready),
      .i_wred_win_valid(win_valid[WIN_WRED]),
      .i_wred_win_req(win_req),
      .o_wred_win_ready(win_ready[WIN_WRED]),
      .o_wred_win_rsp(win_rsp[WIN_WRED]),
      .o_occ_adm_valid(o_occ_adm_valid),
      .o_occ_adm(o_occ_adm),
      .o_occ_adm_unset(occ_adm_unset),
      .o_occ_rel_valid(o_occ_rel_valid),
      .o_occ_rel(o_occ_rel),
      .o_pg_desc(pg_desc),
      .o_pg_occ(pg_occ),
      .o_init_done(adm_init_done)
  );

  // Flow control, or without it no pause, no XOFF and a window of zeros
  if (PFC_EN) begin : g_pfc
    gtm_pfc u_pfc (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cfg          (cfg),
        .i_pfc_rx_valid (i_pfc_rx_valid),
        .i_pfc_rx_enable(i_pfc_rx_enable),
        .i_pfc_rx_quanta(i_pfc_rx_quanta),
        .o_pause        (pause),
        .i_pg_occ       (pg_occ),
        .i_pg_desc      (pg_desc),
        .o_pfc_xoff     (o_pfc_xoff),
        .i_win_valid    (win_valid[WIN_PORT_SPEED]),
        .i_win_req      (win_req),
        .o_win_ready    (win_ready[WIN_PORT_SPEED]),
        .o_win_rsp      (win_rsp[WIN_PORT_SPEED])
    );
  end else begin : g_no_pfc
    logic unused_pfc_inputs;

    assign pause = '0;
    assign o_pfc_xoff = '0;
    assign win_ready[WIN_PORT_SPEED] = win_valid[WIN_PORT_SPEED];
    assign win_rsp[WIN_PORT_SPEED] = '0;
    assign unused_pfc_inputs = ^{i_pfc_rx_valid, i_pfc_rx_enable, i_pfc_rx_quanta, pg_occ, pg_desc};
  end

  logic  rd_bank_nxt_valid;
  bank_t rd_bank_nxt;
  logic  rd_valid;
  cell_t rd_cell;
  logic  rd_stall_nxt;
  data_t rd_data;
  cell_t rd_next;
  logic  free_valid;
  cell_t free_cell;

  gtm_cell_buffer #(
      .NUM_CELLS(NUM_CELLS)
  ) u_cell_buffer (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cw_valid(cw_valid),
      .i_cw(cw),
      .o_cw_ready(cw_ready),
      .o_cw_cell(cw_cell),
      .i_rd_bank_nxt_valid(rd_bank_nxt_valid),
      .i_rd_bank_nxt(rd_bank_nxt),
      .i_rd_valid(rd_valid),
      .i_rd_cell(rd_cell),
      .o_rd_stall_nxt(rd_stall_nxt),
      .o_rd_data(rd_data),
      .o_rd_next(rd_next),
      .i_free_valid(free_valid),
      .i_free_cell(free_cell),
      .i_chain_valid(chain_valid),
      .i_chain(chain),
      .o_chain_ready(chain_ready),
      .i_issue_valid(issue_valid),
      .i_issue(issue),
      .o_issue_ready(issue_ready),
      .i_egr_done_valid(done_egr_valid),
      .i_egr_done(done_egr),
      .i_flush_done_valid(flush_done_valid),
      .i_flush_done(flush_done),
      .o_flush_done_ready(flush_done_ready),
      .o_rel_valid(rel_refs_valid),
      .o_rel(rel_refs),
      .i_rel_ready(rel_refs_ready),
      .o_egr_hold(egr_hold),
      .o_free_cells(free_cells),
      .o_init_done(cb_init_done)
  );

  logic  act_valid;
  act_t  act;
  logic  act_ready;
  logic  peek_valid;
  qid_t  peek_qid;
  len_t  peek_len;
  logic  peek_more;
  logic  pop_valid;
  logic  pop_desc_valid;
  desc_t pop_desc;
  logic  peek_present;
  logic  frozen_valid;
  qid_t  frozen_qid;
  logic  pick_hold;

  gtm_queue_manager #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_DESCS (NUM_CELLS)
  ) u_queue_manager (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enq_valid(enq_valid),
      .i_enq(enq),
      .o_enq_ready(enq_ready),
      .o_act_valid(act_valid),
      .o_act(act),
      .i_act_ready(act_ready),
      .i_peek_valid(peek_valid),
      .i_peek_qid(peek_qid),
      .o_peek_len(peek_len),
      .o_peek_more(peek_more),
      .o_peek_present(peek_present),
      .i_pop_valid(pop_valid),
      .o_pop_desc_valid(pop_desc_valid),
      .o_pop_desc(pop_desc),
      .o_frozen_valid(frozen_valid),
      .o_frozen_qid(frozen_qid),
      .o_pick_hold(pick_hold),
      .o_flush_chain_valid(flush_chain_valid),
      .o_flush_chain(flush_chain),
      .i_flush_chain_ready(flush_chain_ready),
      .o_flush_rel_valid(flush_rel_valid),
      .o_flush_rel(flush_rel),
      .i_flush_rel_ready(flush_rel_ready),
      .o_flush_copy_valid(flush_copy_valid),
      .o_flush_copy(flush_copy),
      .i_flush_copy_ready(flush_copy_ready),
      .o_flush_drop_valid(flush_drop_valid),
      .o_flush_drop_qid(flush_drop_qid),
      .i_flush_drop_ready(flush_drop_ready),
      .o_flush_done(flush_finished),
      .o_flush_egr_hold(flush_egr_hold),
      .o_flush_rel_first(flush_rel_first),
      .o_init_done(qm_init_done)
  );

  // Dequeue path
  logic  deq_valid;
  deq_t  deq;
  logic  pend_free_valid;
  node_t pend_free_node;

  gtm_sched #(
      .NUM_QUEUES(NUM_QUEUES),
      .TIME_W    (TIME_W)
  ) u_sched (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(cfg),
      .i_time(shaper_time),
      .i_queue_set_valid(queue_shape_valid),
      .i_queue_set(queue_shape),
      .o_queue_set_ready(queue_shape_ready),
      .i_act_valid(act_valid),
      .i_act(act),
      .o_act_ready(act_ready),
      .i_qcfg_valid(qcfg_sched_valid),
      .i_qcfg(qcfg_sched),
      .o_qcfg_ready(qcfg_sched_ready),
      .o_peek_valid(peek_valid),
      .o_peek_qid(peek_qid),
      .i_peek_len(peek_len),
      .i_peek_more(peek_more),
      .i_peek_present(peek_present),
      .o_pop_valid(pop_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      // The queue manager pops the queue it peeked a cycle before, so only the
      // checks read the popped queue
      .o_pop_qid(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_pop_desc_valid(pop_desc_valid),
      .i_pop_desc(pop_desc),
      .i_frozen_valid(frozen_valid),
      .i_frozen_qid(frozen_qid),
      .i_pick_hold(pick_hold),
      .o_move_done(move_done),
      .i_pause(pause),
      .i_cir_ok(cir_ok),
      .i_eir_ok(eir_ok),
      .i_port_ok(port_ok),
      .o_deq_valid(deq_valid),
      .o_deq(deq),
      .i_pend_free_valid(pend_free_valid),
      .i_pend_free_node(pend_free_node),
      .o_charge_valid(charge_valid),
      .o_charge_node(charge_node),
      .o_charge_len(charge_len),
      .o_charge_committed(charge_committed),
      .o_init_done(sched_init_done)
  );

  gtm_egress #(
      .WRED_EN(WRED_EN)
  ) u_egress (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_deq_valid(deq_valid),
      .i_deq(deq),
      .o_pend_free_valid(pend_free_valid),
      .o_pend_free_node(pend_free_node),
      .i_pause(pause),
      .i_hold(egr_hold || flush_egr_hold),
      .o_rd_bank_nxt_valid(rd_bank_nxt_valid),
      .o_rd_bank_nxt(rd_bank_nxt),
      .o_rd_valid(rd_valid),
      .o_rd_cell(rd_cell),
      .i_rd_stall_nxt(rd_stall_nxt),
      .i_rd_data(rd_data),
      .i_rd_next(rd_next),
      .o_free_valid(free_valid),
      .o_free_cell(free_cell),
      .o_rel_valid(rel_egr_valid),
      .o_rel(rel_egr),
      .o_done_valid(done_egr_valid),
      .o_done(done_egr),
      .o_m_tvalid(o_m_tvalid),
      .o_m_tdest(o_m_tdest),
      .o_m_tdata(o_m_tdata),
      .o_m_tkeep(o_m_tkeep),
      .o_m_tlast(o_m_tlast),
      .i_m_tready(i_m_tready),
      .o_init_done(egr_init_done)
  );

  // Per-queue counters, with the drops of every flushed packet copy
  stats_tx_t stats_tx;

  assign stats_tx = '{qid: deq.qid, length: deq.desc.length};

  gtm_stats #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_stats (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tx_valid(deq_valid),
      .i_tx(stats_tx),
      .i_adm_valid(o_occ_adm_valid),
      .i_adm(o_occ_adm),
      .i_adm_unset(occ_adm_unset),
      .i_flush_drop_valid(flush_drop_valid),
      .i_flush_drop_qid(flush_drop_qid),
      .o_flush_drop_ready(flush_drop_ready),
      .o_adm_hold(stats_adm_hold),
      .i_win_valid(win_valid[WIN_STATS]),
      .i_win_req(win_req),
      .o_win_ready(win_ready[WIN_STATS]),
      .o_win_rsp(win_rsp[WIN_STATS]),
      .o_init_done(stats_init_done)
  );

`ifndef SYNTHESIS
  // The egress holds back a first beat whose class was paused two cycles
  // before it would leave. With the pause set two cycles after its frame, no
  // paused first beat leaves later than three cycles after the frame.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_d1_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_d2_r;

  always_ff @(posedge i_clk) begin
    pause_d1_r <= pause;
    pause_d2_r <= pause_d1_r;
  end

  a_pause_start_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_free_valid |-> !pause_d2_r[pend_free_node[NODE_W-1:CLASS_W]][pend_free_node[CLASS_W-1:0]]);

  a_flush_pair_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_copy_valid |-> flush_rel_valid);

  a_flush_pair_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_done_valid && flush_done_ready |-> rel_aux_valid && rel_aux_ready
      && (flush_first || (!rel_ingress_valid && !rel_refs_valid)));
`endif

endmodule
