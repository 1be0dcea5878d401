/* Reference of the shapers: token buckets and ideal departure times */
#include <stdio.h>
#include <string.h>

#include "gtm_model.h"

enum { SHAPE_QUEUES = 4096, FRACTION_BITS = 24, RATE_BITS = 30, BURST_BITS = 24 };

/* Errors reported per followed queue and kind. Later ones are only counted,
   so that a run with several queues off their times still ends with its
   figures rather than at the testbench's error limit. */
enum { REPORTED_PER_QUEUE = 5 };

static const double CLOCK_HZ = 425.0e6;

/* Bucket levels and rates in bytes with 24 fraction bits */
struct bucket {
  long long rate;
  long long burst;
  long long level;
  long long stamp;
};

/* A followed queue. Cycles of the ideal schedule are counted from I(0), and
   the observed ones from F(0). */
struct tracked {
  int active;
  int ideal_checked;
  int overhead;
  int variation;
  int allowed_late;
  struct bucket bucket;
  int departures;
  long long first_cycle;
  long long ideal;
  long long first_bound;
  long long last_bound;
  long long running_bytes;
  long long bound_bytes;
  long long last_charge;
  int bound_count;
  long long worst_early;
  long long worst_late;
  int off_departures;
  long long charged;
  long long lowest_credit;
  int over_service;
};

static struct tracked shaped[SHAPE_QUEUES];
static unsigned command_rate;
static unsigned command_burst;
static int shaper_built;

enum { CPL_OK = 0, CPL_UNSUPPORTED = 2, CPL_BAD_QUEUE = 3, CPL_BAD_PORT = 4, CPL_BAD_CLASS = 5, CPL_BAD_RATE = 10,
       CPL_BAD_BURST = 11, RATE_MIN = 4096 };

/* Until the shapers and their command are built, SET_SHAPER is unsupported
   and the shaper window reads as zero and takes writes */
void gm_shape_built(int built)
{
  shaper_built = built;
}

/* The shaper window is read only */
int gm_shape_write_refused(int addr)
{
  return shaper_built && addr >= 0x1000 && addr < 0x2000;
}

void gm_shape_apb_write(int addr, int data)
{
  if (addr == 0x88)
    command_rate = (unsigned)data;
  else if (addr == 0x8C)
    command_burst = (unsigned)data;
}

/* Completion status of SET_SHAPER from the argument registers at its push */
int gm_shape_command_status(int num_queues, unsigned arg0, unsigned arg1)
{
  int target = (int)((arg1 >> 24) & 3);
  int shaped = (int)((command_burst >> 24) & 1);

  if (!shaper_built)
    return CPL_UNSUPPORTED;
  if (target == 0 && (int)(arg0 & 0xFFFF) >= num_queues)
    return CPL_BAD_QUEUE;
  if (target != 0 && ((arg0 >> 16) & 0xFF) >= 16)
    return CPL_BAD_PORT;
  if ((target == 1 || target == 2) && ((arg0 >> 24) & 0xFF) >= 8)
    return CPL_BAD_CLASS;
  if (shaped && (command_rate & 0x3FFFFFFF) < RATE_MIN)
    return CPL_BAD_RATE;
  if (shaped && (command_burst & 0xFFFFFF) == 0)
    return CPL_BAD_BURST;
  return CPL_OK;
}

long long gm_shape_rate_code(double bits_per_second)
{
  double code = bits_per_second / 8.0 / CLOCK_HZ * (double)(1LL << FRACTION_BITS) + 0.5;

  if (code >= (double)(1LL << RATE_BITS))
    return (1LL << RATE_BITS) - 1;
  return (long long)code;
}

double gm_shape_rate_bps(long long rate_code)
{
  return (double)rate_code * 8.0 * CLOCK_HZ / (double)(1LL << FRACTION_BITS);
}

/* min(level + rate x elapsed, burst), exact */
long long gm_shape_refill(long long level, long long rate, long long elapsed, long long burst_bytes)
{
  long long cap = burst_bytes << FRACTION_BITS;

  if (elapsed < 0)
    return level;
  if (level >= cap)
    return level;
  /* Elapsed beyond the time to fill the bucket adds nothing and could overflow */
  if (rate > 0 && elapsed > (cap - level) / rate + 1)
    return cap;
  level += rate * elapsed;
  return level > cap ? cap : level;
}

/* First cycle, counted from now, at which a level below zero is back at zero or more */
long long gm_shape_wait(long long level, long long rate)
{
  if (level >= 0)
    return 0;
  if (rate <= 0)
    return -1;
  return (-level + rate - 1) / rate;
}

/* Elapsed time as the block sees it through a counter of width time_bits */
long long gm_shape_elapsed(long long now, long long then, int time_bits)
{
  unsigned long long mask = time_bits >= 64 ? ~0ULL : (1ULL << time_bits) - 1;

  return (long long)(((unsigned long long)now - (unsigned long long)then) & mask);
}

/* Follow one lone, backlogged shaped queue against its ideal decision times.
   The bucket holds start_level at the first decision, and variation is the
   spread of the delay from a decision to its first beat at the egress. */
void gm_shape_track(int qid, long long rate, int burst, int overhead, long long start_level, int variation)
{
  struct tracked *queue;

  if (qid < 0 || qid >= SHAPE_QUEUES)
    return;
  queue = &shaped[qid];
  memset(queue, 0, sizeof *queue);
  queue->active = 1;
  queue->ideal_checked = 1;
  queue->overhead = overhead;
  queue->variation = variation;
  queue->bucket.rate = rate;
  queue->bucket.burst = burst;
  queue->bucket.level = start_level;
  queue->first_bound = -1;
}

/* Extra cycles a followed queue may leave after its ideal times, for the
   port round robin when other ports send */
void gm_shape_allow_late(int qid, int cycles)
{
  if (qid >= 0 && qid < SHAPE_QUEUES)
    shaped[qid].allowed_late = cycles;
}

/* Measure the long-run rate of a shaped queue that shares its port, without
   ideal times. The window opens at its next departure. */
void gm_shape_meter(int qid, long long rate, int burst, int overhead, int variation)
{
  if (qid < 0 || qid >= SHAPE_QUEUES)
    return;
  memset(&shaped[qid], 0, sizeof shaped[qid]);
  shaped[qid].active = 1;
  shaped[qid].overhead = overhead;
  shaped[qid].variation = variation;
  shaped[qid].bucket.rate = rate;
  shaped[qid].bucket.burst = burst;
  shaped[qid].first_bound = -1;
}

/* No over-service, from the bucket rules alone: the charges of departures j
   to k-1 are at most B + R x (D(k) - D(j)), because the level is at most B
   at D(j) and at least zero at D(k). With D(k) - D(j) at most
   F(k) - F(j) + variation, we keep the lowest C(j) - R F(j) over the earlier
   departures and check departure k against it in constant time. */
static void check_conformance(struct tracked *queue, long long cycle, int qid)
{
  const struct bucket *bucket = &queue->bucket;
  long long credit = (queue->charged << FRACTION_BITS) - bucket->rate * cycle;
  long long allowed = (bucket->burst << FRACTION_BITS) + bucket->rate * queue->variation;

  if (queue->departures > 0 && credit - queue->lowest_credit > allowed && ++queue->over_service <= REPORTED_PER_QUEUE) {
    gm_report_error(cycle, "shaped queue %d: departure %d at cycle %lld exceeds its bucket by %.2f bytes",
                    qid, queue->departures, cycle,
                    (double)(credit - queue->lowest_credit - allowed) / (double)(1LL << FRACTION_BITS));
  }
  if (queue->departures == 0 || credit < queue->lowest_credit)
    queue->lowest_credit = credit;
}

void gm_shape_untrack(int qid)
{
  if (qid >= 0 && qid < SHAPE_QUEUES)
    shaped[qid].active = 0;
}

/* Departure of a followed queue's packet, seen as its first beat. Packet k
   has its ideal time I(k) from I(k-1) and the level after the charge of
   packet k-1 there, so the observed F(k) - F(0) is checked against
   I(k) - I(0) with no restart, and errors add up rather than hide. A
   decision is at most 8 cycles late, plus the round-robin allowance, and
   never early, and the egress delay adds its variation either way. Returns
   the deviation. */
long long gm_shape_departure(long long cycle, int qid, int length)
{
  struct tracked *queue;
  struct bucket *bucket;
  long long deviation = 0, wait, late_bound;
  int held;

  if (qid < 0 || qid >= SHAPE_QUEUES || !shaped[qid].active)
    return 0;
  queue = &shaped[qid];
  bucket = &queue->bucket;
  check_conformance(queue, cycle, qid);
  queue->charged += length + queue->overhead;

  if (!queue->ideal_checked) {
    /* Metered only: every departure after the first closes the window */
    if (queue->first_bound < 0) {
      queue->first_bound = cycle;
    } else {
      queue->bound_bytes += queue->last_charge;
      queue->last_bound = cycle;
      queue->bound_count++;
    }
    queue->last_charge = length + queue->overhead;
    queue->departures++;
    return 0;
  }

  if (queue->departures == 0) {
    queue->first_cycle = cycle;
    queue->ideal = 0;
  } else {
    wait = gm_shape_wait(bucket->level, bucket->rate);
    held = wait > 0;
    if (wait < 1)
      wait = 1;
    bucket->level = gm_shape_refill(bucket->level, bucket->rate, wait, bucket->burst);
    queue->ideal += wait;
    deviation = (cycle - queue->first_cycle) - queue->ideal;
    late_bound = 8 + queue->allowed_late + queue->variation;
    if (deviation < queue->worst_early)
      queue->worst_early = deviation;
    if (deviation > queue->worst_late)
      queue->worst_late = deviation;
    if ((deviation > late_bound || deviation < -queue->variation) && ++queue->off_departures <= REPORTED_PER_QUEUE) {
      gm_report_error(cycle, "shaped queue %d: departure %d at cycle %lld, ideal %lld from the first "
                      "departure at %lld (%lld cycles off, bound %d early and %lld late)", qid,
                      queue->departures, cycle, queue->first_cycle + queue->ideal, queue->first_cycle,
                      deviation, queue->variation, late_bound);
    }

    /* The rate window runs between departures that a closed bucket held back */
    if (queue->first_bound >= 0)
      queue->running_bytes += queue->last_charge;
    if (held) {
      if (queue->first_bound < 0) {
        queue->first_bound = cycle;
        queue->running_bytes = 0;
      } else {
        queue->last_bound = cycle;
        queue->bound_bytes = queue->running_bytes;
      }
      queue->bound_count++;
    }
  }
  queue->last_charge = length + queue->overhead;
  bucket->level -= (long long)queue->last_charge << FRACTION_BITS;
  queue->departures++;
  return deviation;
}

int gm_shape_departures(int qid)
{
  return qid >= 0 && qid < SHAPE_QUEUES ? shaped[qid].departures : 0;
}

/* Departures that the bucket held back (or, for a metered queue, that close
   its window) */
int gm_shape_bound_departures(int qid)
{
  return qid >= 0 && qid < SHAPE_QUEUES ? shaped[qid].bound_count : 0;
}

/* Long-run rate in bits per second between the first and the last held-back
   departure (metered: the first and the last departure), from the charged
   bytes sent in between */
double gm_shape_measured_bps(int qid)
{
  const struct tracked *queue;

  if (qid < 0 || qid >= SHAPE_QUEUES)
    return 0.0;
  queue = &shaped[qid];
  if (queue->bound_count < 2 || queue->last_bound <= queue->first_bound)
    return 0.0;
  return (double)queue->bound_bytes * 8.0 * CLOCK_HZ / (double)(queue->last_bound - queue->first_bound);
}

/* Cycles and charged bytes from the first to the last departure of the rate
   window */
long long gm_shape_span(int qid)
{
  if (qid < 0 || qid >= SHAPE_QUEUES || shaped[qid].first_bound < 0 || shaped[qid].last_bound <= 0)
    return 0;
  return shaped[qid].last_bound - shaped[qid].first_bound;
}

long long gm_shape_window_bytes(int qid)
{
  return qid >= 0 && qid < SHAPE_QUEUES ? shaped[qid].bound_bytes : 0;
}

/* Departures that went beyond the bucket */
int gm_shape_over_service(int qid)
{
  return qid >= 0 && qid < SHAPE_QUEUES ? shaped[qid].over_service : 0;
}

/* Worst deviation from the ideal cycle, early (which 0, negative) or late */
long long gm_shape_worst(int qid, int which)
{
  if (qid < 0 || qid >= SHAPE_QUEUES)
    return 0;
  return which ? shaped[qid].worst_late : shaped[qid].worst_early;
}
