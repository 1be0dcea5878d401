// Shared sizes, fields and records of the traffic manager
package gtm_pkg;

  // Datapath
  localparam int DATA_W = 1024;
  localparam int KEEP_W = DATA_W / 8;
  localparam int CELL_BYTES = 128;
  localparam int CELL_BYTES_W = $clog2(CELL_BYTES);

  // Ports, classes and nodes
  localparam int NUM_PORTS = 16;
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int NUM_CLASSES = 8;
  localparam int CLASS_W = $clog2(NUM_CLASSES);
  localparam int PRIO_W = CLASS_W;
  localparam int NUM_NODES = NUM_PORTS * NUM_CLASSES;
  localparam int NODE_W = $clog2(NUM_NODES);

  // Queues, cells and descriptors at the full build; field widths never shrink
  localparam int MAX_QUEUES = 4096;
  localparam int QID_W = $clog2(MAX_QUEUES);
  localparam int MAX_CELLS = 16384;
  localparam int CELL_W = $clog2(MAX_CELLS);
  localparam int CELL_CNT_W = CELL_W + 1;
  localparam int MAX_DESCS = MAX_CELLS;
  localparam int DESC_W = $clog2(MAX_DESCS);
  localparam int DESC_CNT_W = DESC_W + 1;
  localparam int NUM_BANKS = 4;
  localparam int BANK_W = $clog2(NUM_BANKS);

  // Packets
  localparam int MTU_BYTES = 9216;
  localparam int LEN_W = 14;
  localparam int MTU_CELLS = MTU_BYTES / CELL_BYTES;
  localparam int PKT_CELLS_W = $clog2(MTU_CELLS + 1);
  localparam int HDR_OFFSET_W = CELL_BYTES_W;

  // Multicast
  localparam int NUM_GROUPS = 1024;
  localparam int GROUP_W = $clog2(NUM_GROUPS);
  localparam int COPIES_W = $clog2(NUM_PORTS + 1);

  // Admission
  localparam int NUM_POOLS = 4;
  localparam int POOL_W = $clog2(NUM_POOLS);
  localparam int NUM_PROFILES = 8;
  localparam int PROFILE_W = $clog2(NUM_PROFILES);
  localparam int ALPHA_W = 4;
  localparam int ALPHA_MIN_LOG2 = -6;
  localparam int ALPHA_MAX_CODE = 9;

  // Scheduling
  localparam int DEFICIT_W = 17;
  localparam int QUANTUM_W = 16;
  localparam int PEND_PER_CLASS = 8;
  localparam int PEND_PER_PORT = 8;
  localparam int PEND_CNT_W = $clog2(PEND_PER_CLASS + 1);
  localparam int OVERHEAD_W = 8;

  // Shaping
  localparam int RATE_W = 30;
  localparam int RATE_FRAC_W = 24;
  localparam int BURST_W = 24;

  // Flow control
  localparam int QUANTA_W = 16;

  // Commands
  localparam int CMD_TAG_W = 8;

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [DESC_W-1:0] desc_idx_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [PRIO_W-1:0] prio_t;
  typedef logic [NODE_W-1:0] node_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [PKT_CELLS_W-1:0] pkt_cells_t;
  typedef logic [CELL_CNT_W-1:0] cell_cnt_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [KEEP_W-1:0] keep_t;

  // Classifier sideband on the first ingress beat, field 'mcast' at bit 0
  typedef struct packed {
    logic                    ipv6;
    logic [HDR_OFFSET_W-1:0] hdr_offset;
    logic                    ecn_capable;
    len_t                    length;
    prio_t                   prio;
    port_t                   iport;
    logic [QID_W-1:0]        dest;
    logic                    mcast;
  } sideband_t;

  localparam int TUSER_W = $bits(sideband_t);

  // Queue descriptor, one per packet copy
  typedef struct packed {
    cell_t                   first_cell;
    len_t                    length;
    port_t                   iport;
    prio_t                   prio;
    logic                    headroom;
    logic                    mark;
    logic                    mcast;
    logic                    ipv6;
    logic [HDR_OFFSET_W-1:0] hdr_offset;
  } desc_t;

  // Admission request, one per packet or multicast copy
  typedef struct packed {
    qid_t       qid;
    port_t      iport;
    prio_t      prio;
    pkt_cells_t cells;
    logic       ecn_capable;
    logic       mcast;
    logic       copy_first;
    logic       copy_last;
  } adm_req_t;

  typedef enum logic [3:0] {
    ADM_ADMIT         = 4'd0,
    ADM_MARK          = 4'd1,
    ADM_DROP_DISABLED = 4'd2,
    ADM_DROP_BUFFER   = 4'd3,
    ADM_DROP_POOL     = 4'd4,
    ADM_DROP_QUEUE    = 4'd5,
    ADM_DROP_PG       = 4'd6,
    ADM_DROP_DESC     = 4'd7,
    ADM_DROP_HEADROOM = 4'd8,
    ADM_DROP_WRED     = 4'd9,
    ADM_DROP_WRED_MAX = 4'd10
  } adm_code_e;

  typedef struct packed {
    adm_code_e code;
    logic      headroom;
  } adm_verdict_t;

  function automatic logic adm_admitted(adm_code_e code);
    return code == ADM_ADMIT || code == ADM_MARK;
  endfunction

  // Release of accounted cells
  typedef struct packed {
    qid_t       qid;
    port_t      iport;
    prio_t      prio;
    pkt_cells_t cells;
    logic       headroom;
    logic       rel_queue;
    logic       rel_shared;
  } rel_t;

  // Occupancy event records
  typedef struct packed {
    adm_req_t     req;
    adm_verdict_t verdict;
  } occ_adm_t;

  typedef rel_t occ_rel_t;

  // Ordered enqueue stream
  typedef enum logic [1:0] {
    ENQ_PACKET = 2'd0,
    ENQ_FLUSH  = 2'd1,
    ENQ_DELETE = 2'd2,
    ENQ_MOVE   = 2'd3
  } enq_op_e;

  typedef struct packed {
    enq_op_e              op;
    qid_t                 qid;
    desc_t                desc;
    port_t                port;
    class_t               cls;
    logic [CMD_TAG_W-1:0] tag;
  } enq_t;

  // Queue manager to queue scheduler
  typedef enum logic {
    ACT_QUEUE = 1'b0,
    ACT_MOVE  = 1'b1
  } act_op_e;

  typedef struct packed {
    act_op_e op;
    qid_t    qid;
    port_t   port;
    class_t  cls;
  } act_t;

  // Per-queue settings written by commands
  typedef struct packed {
    qid_t                 qid;
    logic                 enable;
    port_t                port;
    class_t               cls;
    logic [QUANTUM_W-1:0] quantum;
    logic [PROFILE_W-1:0] profile;
  } qcfg_t;

  // Dequeued packet copy
  typedef struct packed {
    qid_t   qid;
    port_t  port;
    class_t cls;
    desc_t  desc;
  } deq_t;

  // Cell write from ingress
  typedef struct packed {
    data_t data;
    logic  first;
    logic  last;
  } cell_wr_t;

  // Chain return to the free engine
  typedef struct packed {
    cell_t      first_cell;
    pkt_cells_t cells;
  } chain_t;

  // Global configuration held by the register block
  typedef struct packed {
    logic                  enable;
    logic [OVERHEAD_W-1:0] overhead;
  } port_cfg_t;

  typedef struct packed {
    logic                 strict;
    logic [QUANTUM_W-1:0] quantum;
  } class_cfg_t;

  typedef struct packed {
    logic [POOL_W-1:0] pool;
    logic              lossless;
    cell_cnt_t         pg_limit;
    cell_cnt_t         xoff;
    cell_cnt_t         xon;
    cell_cnt_t         headroom;
  } prio_cfg_t;

  typedef struct packed {
    logic                                 enable;
    port_cfg_t [NUM_PORTS-1:0]            port;
    class_cfg_t [NUM_NODES-1:0]           node;
    prio_cfg_t [NUM_CLASSES-1:0]          prio;
    cell_cnt_t [NUM_POOLS-1:0]            pool_size;
    logic [NUM_PROFILES-1:0][ALPHA_W-1:0] alpha;
  } cfg_t;

  // Unit events for the error counters and interrupt status
  typedef struct packed {
    logic len_error;
    logic headroom_fault;
    logic drop;
  } events_t;

  // Register windows: address ranges whose registers live in the unit that
  // uses them. The register block forwards each access and waits for the
  // unit's answer.
  typedef enum logic [2:0] {
    WIN_PORT_SPEED  = 3'd0,
    WIN_WRED        = 3'd1,
    WIN_MCAST_QUEUE = 3'd2,
    WIN_GROUP       = 3'd3,
    WIN_STATS       = 3'd4,
    WIN_SHAPER      = 3'd5
  } win_e;

  localparam int NUM_WINDOWS = 6;
  localparam int REG_ADDR_W = 16;
  localparam int REG_DATA_W = 32;

  typedef struct packed {
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } win_req_t;

  typedef struct packed {
    logic                  error;
    logic [REG_DATA_W-1:0] rdata;
  } win_rsp_t;

  // Shaper settings from the SET_SHAPER command
  typedef enum logic [1:0] {
    SHAPE_QUEUE = 2'd0,
    SHAPE_CIR   = 2'd1,
    SHAPE_EIR   = 2'd2,
    SHAPE_PORT  = 2'd3
  } shape_target_e;

  typedef struct packed {
    shape_target_e       target;
    qid_t                index;
    logic                shaped;
    logic [RATE_W-1:0]   rate;
    logic [BURST_W-1:0]  burst;
  } shaper_cfg_t;

  // Shaper engine: charge bytes (length plus overhead), reciprocal of a
  // rate, the slowest rate a command may set, and the fields of the window
  localparam int SHAPER_CHARGE_W = 14;
  localparam int SHAPER_RECIP_W = 32;
  localparam int SHAPER_RATE_MIN = 4096;

  // Cycles from the operands of gtm_mul_pipe to its product
  localparam int SHAPER_MUL_LATENCY = 6;

  // Generation tag of a queue's wheel entry. A queue filed again while its
  // older entry still waits gets the other tag, and an expiry whose tag is
  // not the queue's current one is dropped.
  localparam int WHEEL_TAG_W = 1;

  // Count of a queue's bucket operations, carried by each operation and its
  // reply. A reply whose count is not the queue's newest is dropped, so an
  // older operation's reply never moves a queue after a later charge or
  // setting. A reply can come up to 23 cycles after its request (a refresh
  // behind a setting), in which a queue takes at most 12 operations, so four
  // bits never wrap onto the newest.
  localparam int SHAPER_OP_COUNT_W = 4;

  // Queue bucket settings, with the reciprocal ceil(2^43 / rate)
  typedef struct packed {
    qid_t                      qid;
    logic                      shaped;
    logic [RATE_W-1:0]         rate;
    logic [BURST_W-1:0]        burst;
    logic [SHAPER_RECIP_W-1:0] recip;
  } queue_shape_t;

  typedef enum logic [1:0] {
    SHAPER_FIELD_RATE  = 2'd0,
    SHAPER_FIELD_BURST = 2'd1,
    SHAPER_FIELD_LEVEL = 2'd2
  } shaper_field_e;

  // Per (ingress port, priority) occupancy for flow control
  typedef struct packed {
    cell_cnt_t shared;
    cell_cnt_t headroom;
  } pg_occ_t;

  // Statistics events
  typedef struct packed {
    qid_t qid;
    len_t length;
  } stats_tx_t;

  // Multicast copies
  typedef logic [NUM_PORTS-1:0] port_set_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [COPIES_W-1:0] copies_t;

  // Copy requested for the packet at the ingress head, in request order. An
  // entry with 'none' set stands for a packet whose group is empty.
  typedef struct packed {
    qid_t qid;
    logic last;
    logic none;
  } copy_t;

  // Copies issued for a packet, set in the cell buffer when it ends
  typedef struct packed {
    cell_t   first_cell;
    copies_t copies;
  } copy_issue_t;

  // A copy that has left or been flushed
  typedef struct packed {
    qid_t       qid;
    port_t      iport;
    prio_t      prio;
    logic       headroom;
    pkt_cells_t cells;
    cell_t      first_cell;
  } copy_done_t;

  // ECN marking. The IPv4 mark writes the type-of-service byte and the header
  // checksum, the IPv6 mark the traffic class. An IPv4 header at the split
  // offset has its checksum across two beats, and the upper byte can leave
  // before the lower one is read, so such a copy leaves unmarked.
  localparam int IPV4_MARK_BYTES = 12;
  localparam int IPV6_MARK_BYTES = 2;
  localparam int IPV4_SPLIT_OFFSET = CELL_BYTES - IPV4_MARK_BYTES + 1;

  function automatic logic ecn_markable(logic ipv6, logic [HDR_OFFSET_W-1:0] hdr_offset,
                                        len_t length);
    int reach;
    reach = int'(hdr_offset) + (ipv6 ? IPV6_MARK_BYTES : IPV4_MARK_BYTES);
    if (reach > int'(length)) begin
      return 1'b0;
    end
    return ipv6 || int'(hdr_offset) != IPV4_SPLIT_OFFSET;
  endfunction

  function automatic node_t node_of(port_t port, class_t cls);
    return {port, cls};
  endfunction

  function automatic bank_t cell_bank(cell_t cell_num);
    return cell_num[BANK_W-1:0];
  endfunction

  function automatic pkt_cells_t cells_of(len_t length);
    return pkt_cells_t'((length + len_t'(CELL_BYTES - 1)) >> CELL_BYTES_W);
  endfunction

endpackage
