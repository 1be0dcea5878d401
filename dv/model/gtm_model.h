/* Transaction-level reference model of the traffic manager, called over DPI-C */
#ifndef GTM_MODEL_H
#define GTM_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Every call that takes a cycle gets the testbench's cycle counter at the
 * clock edge that samples the transfer: the edge where o_occ_*_valid is high
 * for events, the edge that ends the APB access phase for register writes,
 * the edge of the first ingress beat for sent packets and of the tlast beat
 * for received ones. All calls use the same counter.
 *
 * Errors are printed as one line with the cycle and counted. Functions that
 * check something return the number of errors they found (0 is good), or 1
 * for a match where noted.
 */

/* Start and reset */
void gm_init(int num_queues, int num_cells);
void gm_reset(long long cycle);

/* APB writes and command completions. gm_apb_write is called for every
 * completed write, with the o_pslverr seen, and returns 1 when pslverr is the
 * expected one. gm_cmd_cpl is called for every read of CMD_CPL that returns
 * VALID, with the raw read data. */
int gm_apb_write(long long cycle, int addr, int data, int strb, int slverr);
int gm_cmd_cpl(long long cycle, int cpl);

/* Occupancy events, raw records from o_occ_adm (35 bits) and o_occ_rel.
 * In each cycle the decision is reported before the release. gm_adm returns
 * 1 when the DUT verdict (code and headroom bit) matches the model. */
int gm_adm(long long cycle, long long adm);
int gm_rel(long long cycle, int rel);
int gm_expected_verdict(void);

/* Packets. gm_pkt_sent takes the raw 43-bit tuser of the first beat and
 * whether the testbench breaks the framing (tlast or tkeep) later on. It is
 * called before the decision for that packet, also when both fall in one cycle.
 * gm_pkt_recv takes what the egress check decoded from the payload and
 * whether the bytes and tkeep were right. */
void gm_pkt_sent(long long cycle, int seq, long long tuser, int framing_error);
void gm_pkt_recv(long long cycle, int port, int seq, int qid, int length, int data_ok);

/* End of test. gm_outstanding counts sent packets still waiting for their
 * request, their egress or their release, so a test drains until it is 0.
 * gm_check_idle checks every count at zero and the FREE_CELLS read from
 * STATUS, and gm_final checks the fate of every sent packet. */
int gm_outstanding(void);
int gm_expected_free_cells(void);
int gm_check_idle(long long cycle, int free_cells);
int gm_final(long long cycle);
void gm_report(void);
int gm_errors(void);

/* Counters for comparison with the block's own registers. gm_dropped takes
 * an adm_code_e value, or -1 for every drop verdict. gm_drop_count is what
 * DROP_COUNT counts: drop verdicts plus malformed packets that no verdict
 * dropped, each packet once. */
int gm_sent(void);
int gm_admitted(void);
int gm_dropped(int code);
int gm_drop_count(void);
int gm_malformed(void);
int gm_received(void);
int gm_queue_cells(int qid);

/* Fairness over a window of egress records, either of queues of one class or
 * of weighted classes of one port. Start the window with gm_fair_begin, name
 * the members with gm_fair_add or gm_fair_add_class (backlogged through the
 * window), and close it with gm_fair_check. For every pair i, j it checks
 *   |B_i/Q_i - B_j/Q_j| <= K + M_i/Q_i + M_j/Q_j
 * where B is the bytes received in the window, Q the quantum, M the longest
 * packet admitted to the member, and K is 3 for queues and 2 for classes. */
void gm_fair_begin(long long cycle);
void gm_fair_add(int qid);
void gm_fair_add_class(int port, int cls);
int gm_fair_check(long long cycle);

/* Queue commands, multicast, WRED and ECN, and the per-queue counters.
 *
 * gm_features names the units of the build (1 where built) and is called
 * once after gm_init. gm_ecn_seen reports, at the egress tlast of a packet
 * that carries an IP header, whether the header left marked CE (1) or as it
 * came (0). gm_stats_read takes one read of STATS_LOW and STATS_HIGH, with
 * the cycle that started the access phase of the STATS_LOW read, and
 * gm_stats_final checks at idle that the clearing reads of a counter add up
 * to its events. gm_cmds_build tells whether flush, delete and move are
 * built, and gm_flushed counts the packets a flush or delete discarded.
 * gm_mcast_copies gives copies admitted (0), dropped (1),
 * left (2), flushed (3, after gm_final) and packets to empty groups (4). */
void gm_features(int wred, int mcast, int stats);
void gm_cmds_build(int built);
int gm_flushed(void);
int gm_ecn_seen(long long cycle, int port, int seq, int marked);
int gm_marks_seen(void);
int gm_marks(void);
int gm_wred_lfsr(void);
int gm_stats_read(long long cycle, long long start, int qid, int index, int clear, int low,
                  int high);
int gm_stats_final(long long cycle, int qid, int index);
long long gm_stats_total(int qid, int index);
int gm_mcast_copies(int which);

/* Discard releases that the model first gave to a unicast packet (mcast 0)
 * or a multicast copy (mcast 1) that then left, and handed to an alike one */
int gm_discards_handed(int mcast);

/* Arithmetic of the WRED ramp, the random number and the IPv4 checksum */
unsigned gm_lfsr_advance(unsigned state);
int gm_wred_ramp(int min, int max, int slope, int enable, int mark_max, int queue_cells, int ecn,
                 unsigned r);
int gm_ipv4_checksum(const unsigned char *header, int length);
int gm_ipv4_mark_checksum(int checksum, int ecn);

/* Flow control and shaping */

/* Counts and settings of the admission replay, and errors counted with the
 * model's own. gm_apply_settings brings admission settings up to the cycle. */
void gm_report_error(long long cycle, const char *format, ...);
void gm_apply_settings(long long cycle);
int gm_shared_cells(int port, int prio);
int gm_headroom_cells(int port, int prio);
int gm_prio_lossless(int prio);
int gm_prio_xoff(int prio);
int gm_prio_xon(int prio);

/* Pause state per (port, priority) from the frames the testbench sends, with
 * PORT_PFC mirrored from the register writes. gm_pfc_frame is called for
 * every priority set in a frame's enable vector, in the cycle of the frame,
 * and gm_pfc_start for the first beat of every packet, with the class of its
 * queue. A first beat of a class paused for more than 12 cycles is an error.
 * gm_pfc_adm and gm_pfc_rel follow every gm_adm and gm_rel, and count the
 * lossless descriptors of each pair. gm_pfc_xoff is called in every cycle
 * out of reset after the events of the cycle, and checks o_pfc_xoff exactly
 * against the level the model evaluated one cycle before. */
void gm_pfc_init(int built, int xoff_check);
void gm_pfc_reset(long long cycle);
int gm_pfc_write_refused(int addr, int data);
void gm_pfc_apb_write(long long cycle, int addr, int data);
long long gm_pfc_pause_cycles(int speed, int quanta);
double gm_pfc_exact_cycles(int speed, int quanta);
void gm_pfc_frame(long long cycle, int port, int prio, int quanta);
int gm_pfc_paused(long long cycle, int port, int prio);
int gm_pfc_start(long long cycle, int port, int prio, int seq);
long long gm_pfc_stop_worst(void);
int gm_pfc_stop_count(void);
int gm_pfc_late_starts(void);
int gm_pfc_lift_count(int port, int kind);
double gm_pfc_lift_latency(int port, int kind, int which);
void gm_pfc_lift_clear(void);
void gm_pfc_adm(long long cycle, long long adm);
void gm_pfc_rel(long long cycle, int rel);
int gm_pfc_xoff(long long cycle, long long xoff_low, long long xoff_high);
int gm_pfc_xoff_level(int port, int prio);
int gm_pfc_xoff_rises(void);
int gm_pfc_xoff_mismatches(void);
void gm_pfc_report(void);

/* Token buckets in bytes with 24 fraction bits, and the ideal departures of
 * a lone backlogged shaped queue. gm_shape_track starts following a queue,
 * gm_shape_allow_late widens its late bound by the port round robin,
 * gm_shape_meter only measures its rate, and gm_shape_departure takes the
 * first beat of each of its packets. */
long long gm_shape_rate_code(double bits_per_second);
double gm_shape_rate_bps(long long rate_code);
long long gm_shape_refill(long long level, long long rate, long long elapsed, long long burst_bytes);
long long gm_shape_wait(long long level, long long rate);
long long gm_shape_elapsed(long long now, long long then, int time_bits);
void gm_shape_track(int qid, long long rate, int burst, int overhead, long long start_level, int variation);
void gm_shape_allow_late(int qid, int cycles);
void gm_shape_meter(int qid, long long rate, int burst, int overhead, int variation);
void gm_shape_untrack(int qid);
long long gm_shape_departure(long long cycle, int qid, int length);
int gm_shape_departures(int qid);
int gm_shape_bound_departures(int qid);
double gm_shape_measured_bps(int qid);
long long gm_shape_worst(int qid, int which);
int gm_shape_over_service(int qid);
long long gm_shape_span(int qid);
long long gm_shape_window_bytes(int qid);
void gm_shape_built(int built);
int gm_shape_write_refused(int addr);
void gm_shape_apb_write(int addr, int data);
int gm_shape_command_status(int num_queues, unsigned arg0, unsigned arg1);

#ifdef __cplusplus
}
#endif

#endif
