// Records passed between the parts of the ingress
package gtm_ingress_pkg;
  import gtm_pkg::*;

  localparam int BEAT_DEPTH = 16;
  localparam int PKT_DEPTH = BEAT_DEPTH;

  typedef logic [$clog2(PKT_DEPTH+1)-1:0] pkt_count_t;

  // Beat FIFO entry. A fault entry takes the place of the beat where a fault
  // was seen, ends the packet as malformed and carries no data.
  typedef struct packed {
    data_t data;
    logic  first;
    logic  last;
    logic  fault;
  } beat_t;

  typedef struct packed {
    logic                    mcast;
    qid_t                    qid;
    len_t                    length;
    port_t                   iport;
    prio_t                   prio;
    pkt_cells_t              cells;
    logic                    ipv6;
    logic [HDR_OFFSET_W-1:0] hdr_offset;
  } pkt_info_t;

  // Verdict of a packet. A multicast packet is admitted when any copy is,
  // and 'copies' counts its admitted copies.
  typedef struct packed {
    adm_verdict_t verdict;
    copies_t      copies;
  } pkt_verdict_t;

  // Admitted copy of a multicast packet
  typedef struct packed {
    qid_t qid;
    logic mark;
  } copy_admit_t;
endpackage
