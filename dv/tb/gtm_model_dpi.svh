// Imports of the C reference model, see dv/model/gtm_model.h for the calls

import "DPI-C" function void gm_init(
  input int num_queues,
  input int num_cells
);
import "DPI-C" function void gm_reset(input longint cycle);

import "DPI-C" function int gm_apb_write(
  input longint cycle,
  input int addr,
  input int data,
  input int strb,
  input int slverr
);
import "DPI-C" function int gm_cmd_cpl(
  input longint cycle,
  input int cpl
);

import "DPI-C" function int gm_adm(
  input longint cycle,
  input longint adm
);
import "DPI-C" function int gm_rel(
  input longint cycle,
  input int rel
);
import "DPI-C" function int gm_expected_verdict();

import "DPI-C" function void gm_pkt_sent(
  input longint cycle,
  input int seq,
  input longint tuser,
  input int framing_error
);
import "DPI-C" function void gm_pkt_recv(
  input longint cycle,
  input int port,
  input int seq,
  input int qid,
  input int length,
  input int data_ok
);

import "DPI-C" function int gm_outstanding();
import "DPI-C" function int gm_expected_free_cells();
import "DPI-C" function int gm_check_idle(
  input longint cycle,
  input int free_cells
);
import "DPI-C" function int gm_final(input longint cycle);
import "DPI-C" function void gm_report();
import "DPI-C" function int gm_errors();

import "DPI-C" function int gm_sent();
import "DPI-C" function int gm_admitted();
import "DPI-C" function int gm_dropped(input int code);
import "DPI-C" function int gm_drop_count();
import "DPI-C" function int gm_malformed();
import "DPI-C" function int gm_received();
import "DPI-C" function int gm_queue_cells(input int qid);

import "DPI-C" function void gm_fair_begin(input longint cycle);
import "DPI-C" function void gm_fair_add(input int qid);
import "DPI-C" function void gm_fair_add_class(
  input int port,
  input int cls
);
import "DPI-C" function int gm_fair_check(input longint cycle);

// Queue commands, multicast, WRED and ECN, and the per-queue counters
import "DPI-C" function void gm_features(
  input int wred,
  input int mcast,
  input int stats
);
import "DPI-C" function void gm_cmds_build(input int built);
import "DPI-C" function int gm_flushed();
import "DPI-C" function int gm_ecn_seen(
  input longint cycle,
  input int port,
  input int seq,
  input int marked
);
import "DPI-C" function int gm_marks_seen();
import "DPI-C" function int gm_marks();
import "DPI-C" function int gm_wred_lfsr();
import "DPI-C" function int gm_stats_read(
  input longint cycle,
  input longint start,
  input int qid,
  input int index,
  input int clear,
  input int low,
  input int high
);
import "DPI-C" function int gm_stats_final(
  input longint cycle,
  input int qid,
  input int index
);
import "DPI-C" function longint gm_stats_total(
  input int qid,
  input int index
);
import "DPI-C" function int gm_mcast_copies(input int which);
import "DPI-C" function int gm_discards_handed(input int mcast);

// Flow control and shaping
import "DPI-C" function int gm_shared_cells(
  input int port,
  input int prio
);
import "DPI-C" function int gm_headroom_cells(
  input int port,
  input int prio
);
import "DPI-C" function void gm_pfc_init(
  input int built,
  input int xoff_check
);
import "DPI-C" function void gm_pfc_reset(input longint cycle);
import "DPI-C" function longint gm_pfc_pause_cycles(
  input int speed,
  input int quanta
);
import "DPI-C" function void gm_pfc_frame(
  input longint cycle,
  input int port,
  input int prio,
  input int quanta
);
import "DPI-C" function int gm_pfc_paused(
  input longint cycle,
  input int port,
  input int prio
);
import "DPI-C" function int gm_pfc_start(
  input longint cycle,
  input int port,
  input int prio,
  input int seq
);
import "DPI-C" function longint gm_pfc_stop_worst();
import "DPI-C" function int gm_pfc_stop_count();
import "DPI-C" function int gm_pfc_late_starts();
import "DPI-C" function int gm_pfc_lift_count(
  input int port,
  input int kind
);
import "DPI-C" function real gm_pfc_lift_latency(
  input int port,
  input int kind,
  input int which
);
import "DPI-C" function void gm_pfc_lift_clear();
import "DPI-C" function void gm_pfc_adm(
  input longint cycle,
  input longint adm
);
import "DPI-C" function void gm_pfc_rel(
  input longint cycle,
  input int rel
);
import "DPI-C" function int gm_pfc_xoff(
  input longint cycle,
  input longint xoff_low,
  input longint xoff_high
);
import "DPI-C" function int gm_pfc_xoff_rises();
import "DPI-C" function void gm_pfc_report();

import "DPI-C" function void gm_shape_built(input int built);
import "DPI-C" function longint gm_shape_rate_code(input real bits_per_second);
import "DPI-C" function longint gm_shape_wait(
  input longint level,
  input longint rate
);
import "DPI-C" function void gm_shape_track(
  input int qid,
  input longint rate,
  input int burst,
  input int overhead,
  input longint start_level,
  input int variation
);
import "DPI-C" function void gm_shape_allow_late(
  input int qid,
  input int cycles
);
import "DPI-C" function void gm_shape_meter(
  input int qid,
  input longint rate,
  input int burst,
  input int overhead,
  input int variation
);
import "DPI-C" function int gm_shape_over_service(input int qid);
import "DPI-C" function void gm_shape_untrack(input int qid);
import "DPI-C" function longint gm_shape_departure(
  input longint cycle,
  input int qid,
  input int length
);
import "DPI-C" function int gm_shape_departures(input int qid);
import "DPI-C" function int gm_shape_bound_departures(input int qid);
import "DPI-C" function longint gm_shape_span(input int qid);
import "DPI-C" function longint gm_shape_window_bytes(input int qid);
import "DPI-C" function real gm_shape_rate_bps(input longint rate_code);
import "DPI-C" function real gm_shape_measured_bps(input int qid);
import "DPI-C" function longint gm_shape_worst(
  input int qid,
  input int which
);
