// Records passed between the parts of the egress
package gtm_egress_pkg;
  import gtm_pkg::*;

  // Beat FIFO of each port
  localparam int BEAT_FIFO_DEPTH = 8;
  localparam int BEAT_PTR_W = $clog2(BEAT_FIFO_DEPTH);
  localparam int BEAT_CNT_W = $clog2(BEAT_FIFO_DEPTH + 1);
  localparam int BEAT_SLOT_W = PORT_W + BEAT_PTR_W;

  // Bytes used in the last cell of a packet, 0 standing for a full cell
  typedef logic [CELL_BYTES_W-1:0] tail_bytes_t;

  // ECN mark of a copy and where its IP header starts
  typedef struct packed {
    logic                    mark;
    logic                    ipv6;
    logic [HDR_OFFSET_W-1:0] hdr_offset;
  } ecn_mark_t;

  // Packet handed from the start gate to the fetch engine
  typedef struct packed {
    class_t      cls;
    qid_t        qid;
    cell_t       first_cell;
    pkt_cells_t  cells;
    tail_bytes_t tail_bytes;
    port_t       iport;
    prio_t       prio;
    logic        headroom;
    logic        mcast;
    ecn_mark_t   ecn;
  } egr_pkt_t;

  // Beat fields kept in the beat RAM beside the data
  typedef struct packed {
    cell_t       cell_num;
    logic        last;
    tail_bytes_t tail_bytes;
    qid_t        qid;
    port_t       iport;
    prio_t       prio;
    pkt_cells_t  cells;
    logic        headroom;
    logic        mcast;
    cell_t       first_cell;
  } beat_info_t;

  // Beat fields the arbiter needs before it reads the RAM, kept in flops
  typedef struct packed {
    logic   first;
    class_t cls;
    logic   epoch;
  } beat_tag_t;

endpackage
