// Multicast replication sits between the ingress request queue and admission.
// A unicast request passes through one register. A multicast request reads its
// group's port set from the group table, and we then issue one admission
// request per member port, lowest port first, into the multicast queue of that
// port for the packet's priority. The group of the next packet is read while
// the copies of the one before are issued, so copies of back-to-back packets
// leave at one per cycle. Every copy issued is also reported to the ingress,
// which pairs it with its verdict. The unit owns the multicast queue and group
// table windows. A copy whose queue entry is not enabled goes to admission
// flagged unset and is dropped there, and enabling a queue that another port
// holds at that priority is refused.
module gtm_mcast
  import gtm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Packet requests from the ingress, the group in the queue field
    input  logic     i_pkt_valid,
    input  adm_req_t i_pkt,
    output logic     o_pkt_ready,

    // Admission requests, one per packet or copy
    output logic     o_adm_req_valid,
    output adm_req_t o_adm_req,
    output logic     o_adm_req_unset,
    input  logic     i_adm_req_ready,

    // Copies issued, pushed to the ingress copy queue
    output logic  o_copy_valid,
    output copy_t o_copy,
    input  logic  i_copy_room,

    // Register windows
    input  logic     i_queue_win_valid,
    output logic     o_queue_win_ready,
    output win_rsp_t o_queue_win_rsp,
    input  logic     i_group_win_valid,
    output logic     o_group_win_ready,
    output win_rsp_t o_group_win_rsp,
    input  win_req_t i_win_req
);

  localparam int QUEUE_ENTRIES = NUM_PORTS * NUM_CLASSES;
  localparam int QUEUE_INDEX_W = $clog2(QUEUE_ENTRIES);
  localparam int QUEUE_ENABLE_BIT = 15;
  localparam logic [3:0] GROUP_INDEX_WORD = 4'd0;
  localparam logic [3:0] GROUP_MEMBERS_WORD = 4'd1;

  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;

  function automatic port_t lowest_port(port_set_t ports);
    port_t found;
    found = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (ports[port]) begin
        found = port_t'(port);
      end
    end
    return found;
  endfunction

  // Multicast queue of each (port, priority), written only from the window.
  // Only enabled entries are compared, and a write that enables a queue
  // another port's enabled entry holds at the same priority is refused, so
  // that one packet never puts two copies into one queue. The queue field is
  // kept as written while the entry is disabled.
  qid_t queue_r[QUEUE_ENTRIES];
  logic [QUEUE_ENTRIES-1:0] queue_en_r;
  queue_index_t queue_win_index;
  port_t queue_win_port;
  prio_t queue_win_prio;
  qid_t queue_win_qid;
  logic queue_win_en;
  logic queue_write;
  logic queue_taken;
  logic queue_win_ready_r;
  logic queue_win_error_r;
  qid_t queue_win_rdata_r;
  logic queue_win_rdata_en_r;

  assign queue_win_index = i_win_req.addr[QUEUE_INDEX_W+1:2];
  assign {queue_win_port, queue_win_prio} = queue_win_index;
  assign queue_win_qid = i_win_req.wdata[QID_W-1:0];
  assign queue_win_en = i_win_req.wdata[QUEUE_ENABLE_BIT];
  assign queue_write = i_queue_win_valid && i_win_req.write;

  always_comb begin
    queue_taken = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (queue_win_en && port_t'(port) != queue_win_port && queue_en_r[{port_t'(port), queue_win_prio}] &&
          queue_r[{port_t'(port), queue_win_prio}] == queue_win_qid) begin
        queue_taken = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < QUEUE_ENTRIES; entry++) begin
        queue_r[entry] <= '0;
      end
      queue_en_r <= '0;
    end else if (queue_write && !queue_taken) begin
      queue_r[queue_win_index] <= queue_win_qid;
      queue_en_r[queue_win_index] <= queue_win_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_win_ready_r <= 1'b0;
      queue_win_error_r <= 1'b0;
      queue_win_rdata_r <= '0;
      queue_win_rdata_en_r <= 1'b0;
    end else begin
      queue_win_ready_r <= i_queue_win_valid;
      queue_win_error_r <= queue_write && queue_taken;
      if (i_queue_win_valid) begin
        queue_win_rdata_r <= queue_r[queue_win_index];
        queue_win_rdata_en_r <= queue_en_r[queue_win_index];
      end
    end
  end

  assign o_queue_win_ready = queue_win_ready_r;
  assign o_queue_win_rsp = '{
          error: queue_win_error_r,
          rdata: REG_DATA_W'({queue_win_rdata_en_r, (QUEUE_ENABLE_BIT - QID_W)'(0), queue_win_rdata_r})
      };

  // Group table window
  logic [3:0] group_word;
  logic group_index_access;
  logic group_members_access;
  group_t group_index_r;
  logic group_read_pending_r;
  logic group_read_issue;
  logic group_read_wait_r;
  logic group_answer_r;
  logic group_error_r;
  logic [REG_DATA_W-1:0] group_rdata_r;

  assign group_word = i_win_req.addr[5:2];
  assign group_index_access = i_group_win_valid && group_word == GROUP_INDEX_WORD;
  assign group_members_access = i_group_win_valid && group_word == GROUP_MEMBERS_WORD;

  // Group table: port sets in RAM, and a flop per group that says it has been
  // written, so that reset empties the table without a walk.
  logic [NUM_GROUPS-1:0] group_written_r;
  logic group_we;
  logic group_re;
  group_t group_raddr;
  port_set_t group_rdata;
  logic group_read_written_r;
  port_set_t group_members;

  assign group_we = group_members_access && i_win_req.write;

  gtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(NUM_PORTS)
  ) u_group_ram (
      .i_clk  (i_clk),
      .i_re   (group_re),
      .i_raddr(group_raddr),
      .o_rdata(group_rdata),
      .i_we   (group_we),
      .i_waddr(group_index_r),
      .i_wdata(i_win_req.wdata[NUM_PORTS-1:0])
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_written_r <= '0;
    end else if (group_we) begin
      group_written_r[group_index_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_re) begin
      group_read_written_r <= group_written_r[group_raddr];
    end
  end

  assign group_members = group_read_written_r ? group_rdata : '0;

  // A register read waits until the read port is free of replication
  // lookups, which take it for one cycle per packet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_index_r <= '0;
      group_read_pending_r <= 1'b0;
      group_read_wait_r <= 1'b0;
      group_answer_r <= 1'b0;
      group_error_r <= 1'b0;
      group_rdata_r <= '0;
    end else begin
      group_answer_r <= 1'b0;
      group_error_r  <= 1'b0;
      if (group_index_access && i_win_req.write) begin
        group_index_r <= i_win_req.wdata[GROUP_W-1:0];
      end
      if (i_group_win_valid) begin
        if (group_members_access && !i_win_req.write) begin
          group_read_pending_r <= 1'b1;
        end else begin
          group_answer_r <= 1'b1;
          group_error_r <= !group_index_access && !group_members_access;
          group_rdata_r <= group_index_access ? REG_DATA_W'(group_index_r) : '0;
          if (group_index_access && i_win_req.write) begin
            group_rdata_r <= '0;
          end
        end
      end
      if (group_read_issue) begin
        group_read_pending_r <= 1'b0;
      end
      group_read_wait_r <= group_read_issue;
      if (group_read_wait_r) begin
        group_answer_r <= 1'b1;
        group_rdata_r  <= REG_DATA_W'(group_members);
      end
    end
  end

  assign o_group_win_ready = group_answer_r;
  assign o_group_win_rsp = '{error: group_error_r, rdata: group_rdata_r};

  // Expansion in three stages: the group read, a packet waiting with its
  // members, and the packet whose copies are being issued. Unicast requests
  // pass only when all three are empty, so requests keep their order.
  logic read_valid_r;
  adm_req_t read_pkt_r;
  logic next_valid_r;
  adm_req_t next_pkt_r;
  port_set_t next_members_r;
  logic issue_valid_r;
  adm_req_t pkt_r;
  port_set_t members_r;
  logic first_copy_r;
  logic out_valid_r;
  adm_req_t out_r;
  logic out_unset_r;

  logic out_free;
  logic expand_empty;
  logic lookup;
  port_t copy_port;
  port_set_t members_left;
  logic issue_copy;
  logic issue_unicast;
  logic empty_group;
  logic issue_done;
  logic issue_free;
  logic load_from_next;
  logic load_from_read;
  logic next_valid_nxt;
  queue_index_t copy_entry;

  assign out_free = !out_valid_r || i_adm_req_ready;
  assign expand_empty = !read_valid_r && !next_valid_r && !issue_valid_r;

  assign copy_port = lowest_port(members_r);
  assign copy_entry = {copy_port, pkt_r.prio};
  assign members_left = members_r & ~(port_set_t'(1) << copy_port);
  assign empty_group = issue_valid_r && members_r == '0;
  assign issue_copy = issue_valid_r && members_r != '0 && out_free && i_copy_room;
  assign issue_done = (issue_copy && members_left == '0) || (empty_group && i_copy_room);
  assign issue_free = !issue_valid_r || issue_done;

  assign load_from_next = issue_free && next_valid_r;
  assign load_from_read = issue_free && !next_valid_r && read_valid_r;

  always_comb begin
    next_valid_nxt = next_valid_r;
    if (load_from_next) begin
      next_valid_nxt = read_valid_r;
    end else if (read_valid_r && !load_from_read) begin
      next_valid_nxt = 1'b1;
    end
  end

  // A lookup needs the waiting stage to be free when its members arrive.
  assign lookup = i_pkt_valid && i_pkt.mcast && !group_read_pending_r && !next_valid_nxt;
  assign issue_unicast = i_pkt_valid && !i_pkt.mcast && expand_empty && out_free;
  assign o_pkt_ready = lookup || issue_unicast;

  assign group_read_issue = group_read_pending_r;
  assign group_re = lookup || group_read_issue;
  assign group_raddr = lookup ? i_pkt.qid[GROUP_W-1:0] : group_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      next_valid_r <= 1'b0;
      issue_valid_r <= 1'b0;
      members_r <= '0;
      first_copy_r <= 1'b0;
    end else begin
      read_valid_r <= lookup;
      next_valid_r <= next_valid_nxt;
      if (load_from_next || load_from_read) begin
        issue_valid_r <= 1'b1;
        members_r <= load_from_next ? next_members_r : group_members;
        first_copy_r <= 1'b1;
      end else if (issue_done) begin
        issue_valid_r <= 1'b0;
        members_r <= '0;
      end else if (issue_copy) begin
        members_r <= members_left;
        first_copy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup) begin
      read_pkt_r <= i_pkt;
    end
    if (read_valid_r && !load_from_read) begin
      next_pkt_r <= read_pkt_r;
      next_members_r <= group_members;
    end
    if (load_from_next) begin
      pkt_r <= next_pkt_r;
    end else if (load_from_read) begin
      pkt_r <= read_pkt_r;
    end
  end

  // Output register towards admission
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_r <= '0;
      out_unset_r <= 1'b0;
    end else begin
      if (i_adm_req_ready) begin
        out_valid_r <= 1'b0;
      end
      if (issue_unicast) begin
        out_valid_r <= 1'b1;
        out_r <= i_pkt;
        out_unset_r <= 1'b0;
      end else if (issue_copy) begin
        out_valid_r <= 1'b1;
        out_unset_r <= !queue_en_r[copy_entry];
        out_r <= '{
            qid: queue_r[copy_entry],
            iport: pkt_r.iport,
            prio: pkt_r.prio,
            cells: pkt_r.cells,
            ecn_capable: pkt_r.ecn_capable,
            mcast: 1'b1,
            copy_first: first_copy_r,
            copy_last: members_left == '0
        };
      end
    end
  end

  assign o_adm_req_valid = out_valid_r;
  assign o_adm_req = out_r;
  assign o_adm_req_unset = out_unset_r;

  // Copies reported to the ingress, including the marker of an empty group
  assign o_copy_valid = issue_copy || (empty_group && i_copy_room);
  assign o_copy = '{
          qid: queue_r[copy_entry],
          last: members_left == '0 || empty_group,
          none: empty_group
      };

  logic unused_inputs;

  assign unused_inputs = ^{
    i_win_req.addr,
    i_win_req.wdata,
    pkt_r.qid,
    pkt_r.mcast,
    pkt_r.copy_first,
    pkt_r.copy_last
  };

`ifndef SYNTHESIS
  a_window_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_queue_win_valid && i_group_win_valid));

  a_one_group_read_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_group_win_valid |-> !group_read_pending_r && !group_read_wait_r);

  a_no_lookup_and_register_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lookup && group_read_issue));

  a_copy_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_copy_valid |-> i_copy_room && (o_copy.none || issue_copy));

  a_copy_in_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_copy_valid |-> issue_valid_r);

  a_unicast_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_unicast |-> expand_empty);

  a_members_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r && !load_from_read |-> !next_valid_r || load_from_next);

  a_queue_entries_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_write && !queue_taken |=> o_queue_win_ready && !o_queue_win_rsp.error);

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adm_req_valid && !i_adm_req_ready |=> o_adm_req_valid && $stable(
      o_adm_req
  ) && $stable(
      o_adm_req_unset
  ));

  a_unset_only_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_adm_req_unset |-> o_adm_req.mcast);

  // Enabled entries of one priority name different queues
  logic queue_shared;

  always_comb begin
    queue_shared = 1'b0;
    for (int prio = 0; prio < NUM_CLASSES; prio++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int other = port + 1; other < NUM_PORTS; other++) begin
          if (queue_en_r[port*NUM_CLASSES+prio] && queue_en_r[other*NUM_CLASSES+prio] &&
              queue_r[port*NUM_CLASSES+prio] == queue_r[other*NUM_CLASSES+prio]) begin
            queue_shared = 1'b1;
          end
        end
      end
    end
  end

  a_enabled_queues_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !queue_shared);
`endif

endmodule
