/* Calls between the core of the reference model and its feature files */
#ifndef GTM_MODEL_CORE_H
#define GTM_MODEL_CORE_H

#include <stddef.h>

enum {
  GMC_ADMIT,
  GMC_MARK,
  GMC_DROP_DISABLED,
  GMC_DROP_BUFFER,
  GMC_DROP_POOL,
  GMC_DROP_QUEUE,
  GMC_DROP_PG,
  GMC_DROP_DESC,
  GMC_DROP_HEADROOM,
  GMC_DROP_WRED,
  GMC_DROP_WRED_MAX
};

enum { GMC_PORT_DISABLED = 12 };

/* Fields of a release word of the release event port */
struct gmc_release {
  int shared;
  int queue_share;
  int headroom;
  int cells;
  int prio;
  int iport;
  int qid;
};

/* Offered by the core */
void gmc_error(long long cycle, const char *format, ...);
struct gmc_release gmc_decode_release(int rel);

/* Room for one more item of size bytes in an array of count items: a full
   array grows to twice its capacity, or to first items when it has none */
void *gmc_grow(void *items, int count, int *capacity, int first, size_t size);
int gmc_num_queues(void);
int gmc_num_cells(void);
int gmc_queue_live(int qid);
int gmc_queue_port(int qid);
int gmc_queue_profile(int qid);
int gmc_queue_cells(int qid);
int gmc_lossless(int prio);
int gmc_arrivals(void);
void gmc_apply_settings(long long cycle);

/* Verdict (code << 1 | headroom) of a request, as a unicast packet or as a
   multicast copy decided after the packet's first admitted copy */
int gmc_decide(int qid, int iport, int prio, int cells, int ecn, int later_copy);
int gmc_decide_live(int live, int qid, int iport, int prio, int cells, int ecn, int later_copy);
int gmc_live_choices(int qid, long long sent, int choices[2]);
void gmc_live_chosen(int qid, int live, int code);
void gmc_take(int qid, int iport, int prio, int cells, int headroom, int shared);
void gmc_give(long long cycle, int qid, int iport, int prio, int cells, int headroom,
              int queue_share, int shared);
void gmc_count_verdict(int code);
void gmc_count_drop(void);
void gmc_count_malformed(void);

/* Offered by the feature files */
void gm_feat_reset(long long cycle);
void gm_feat_settings(long long cycle);
int gm_feat_write_error(int addr, int data, int strb, int expect_error);
void gm_feat_write(long long cycle, int addr, int data);

void gm_mcast_build(int built);
void gm_mcast_reset(long long cycle);
int gm_mcast_write_error(int addr, int data, int strb, int expect_error);
void gm_mcast_write(long long cycle, int addr, int data);
int gm_mcast_sent(long long cycle, int seq, long long tuser, int framing_error);
int gm_mcast_adm(long long cycle, long long adm);
void gm_mcast_unicast_decided(long long cycle, int arrival);
int gm_mcast_rel(long long cycle, const struct gmc_release *release);
int gm_mcast_recv(long long cycle, int port, int seq, int qid, int length, int data_ok);
int gm_mcast_open(void);
void gm_mcast_final(long long cycle);
int gm_mcast_copy_marked(int seq, int port);
int gm_mcast_discards_handed(void);

void gm_wred_build(int built);
void gm_wred_reset(void);
void gm_wred_settings(long long cycle);
int gm_wred_write_error(int addr, int data, int expect_error);
void gm_wred_write(long long cycle, int addr, int data);
int gm_wred_decide(int profile, int queue_cells, int ecn);
void gm_wred_evaluated(void);
void gm_wred_fate(int seq, int marked);
void gm_wred_copy_marked(void);

int gm_cmds_built(void);
int gm_cmds_port_enabled(int port);
void gm_cmds_pushed(long long cycle, int opcode, int qid, int port, int cls);
void gm_cmds_completed(long long cycle, int opcode, int qid);
void gm_cmds_cancel(int opcode, int qid);
int gm_cmds_delete_free(int qid);
int gm_cmds_dead(int qid);
void gm_cmds_dead_seen(int qid);
void gm_cmds_live_after_dead(int qid);
int gm_cmds_touched(int qid);
unsigned gm_cmds_ports(int qid, long long sent);
int gm_cmds_may_overtake(int qid, long long older_sent, long long newer_sent, int port);
int gm_cmds_may_skip(int qid, long long older_sent, long long newer_sent);
int gm_cmds_flushable(int qid, long long sent);
int gm_cmds_discardable(int qid, long long sent, long long cycle);

void gm_stats_build(int num_queues);
void gm_stats_reset(void);
int gm_stats_write_error(int addr, int data, int expect_error);
void gm_stats_verdict(long long cycle, int qid, int code);
void gm_stats_sent(long long cycle, int qid, int length);
void gm_stats_flushed(long long cycle, int qid, int amount);
void gm_stats_departure_moved(long long cycle, int from, int to, int length);

#endif
