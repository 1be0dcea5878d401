/* Reference of the shapers: token buckets and ideal departure times */
#include <stdio.h>
#include <string.h>

#include "gtm_model.h"

enum { SHAPE_QUEUES = 4096, FRACTION_BITS = 24, RATE_BITS = 30, BURST_BITS = 24 };

static const double CLOCK_HZ = 425.0e6;

/* Bucket levels and rates in bytes with 24 fraction bits */
struct bucket {
  long long rate;
  long long burst;
  long long level;
  long long stamp;
};

struct tracked {
  int active;
  int overhead;
  struct bucket bucket;
  int departures;
  long long first_bound;
  long long last_bound;
  long long running_bytes;
  long long bound_bytes;
  long long last_charge;
  int bound_count;
  long long worst_early;
  long long worst_late;
  int off_departures;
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

/* Follow one lone, backlogged shaped queue. The first departure anchors the
   schedule, with the bucket at the given level then. */
void gm_shape_track(int qid, long long rate, int burst, int overhead, long long start_level)
{
  struct tracked *queue;

  if (qid < 0 || qid >= SHAPE_QUEUES)
    return;
  queue = &shaped[qid];
  memset(queue, 0, sizeof *queue);
  queue->active = 1;
  queue->overhead = overhead;
  queue->bucket.rate = rate;
  queue->bucket.burst = burst;
  queue->bucket.level = start_level;
  queue->first_bound = -1;
}

/* Departure of a tracked queue's packet at the egress (its first beat). One
   that the bucket held back is checked against the ideal cycle, and the
   schedule goes on from the ideal cycle, so errors add up rather than hide.
   One that the bucket allowed at once restarts the schedule from its own
   cycle. Returns the deviation of a held-back departure, 0 otherwise. */
long long gm_shape_departure(long long cycle, int qid, int length, int tolerance)
{
  struct tracked *queue;
  struct bucket *bucket;
  long long deviation = 0, wait;

  if (qid < 0 || qid >= SHAPE_QUEUES || !shaped[qid].active)
    return 0;
  queue = &shaped[qid];
  bucket = &queue->bucket;

  if (queue->departures == 0) {
    bucket->stamp = cycle;
  } else {
    if (queue->first_bound >= 0)
      queue->running_bytes += queue->last_charge;
    wait = gm_shape_wait(bucket->level, bucket->rate);
    if (wait > 0) {
      /* Held back, so the ideal cycle follows from the previous ideal one */
      long long ideal = bucket->stamp + wait;

      deviation = cycle - ideal;
      if (deviation < queue->worst_early)
        queue->worst_early = deviation;
      if (deviation > queue->worst_late)
        queue->worst_late = deviation;
      if (deviation > tolerance || deviation < -tolerance) {
        queue->off_departures++;
        gm_report_error(cycle, "shaped queue %d: departure %d at cycle %lld, ideal %lld "
                        "(%lld cycles off, bound %d)", qid, queue->departures, cycle, ideal,
                        deviation, tolerance);
      }
      if (queue->first_bound < 0) {
        queue->first_bound = cycle;
        queue->running_bytes = 0;
      } else {
        queue->last_bound = cycle;
        queue->bound_bytes = queue->running_bytes;
      }
      queue->bound_count++;
      bucket->level = gm_shape_refill(bucket->level, bucket->rate, wait, bucket->burst);
      bucket->stamp = ideal;
    } else {
      /* Allowed at once, so its time is the scheduler's */
      bucket->level = gm_shape_refill(bucket->level, bucket->rate, cycle - bucket->stamp,
                                      bucket->burst);
      bucket->stamp = cycle;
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

/* Departures that the bucket held back, the first of which opens the rate window */
int gm_shape_bound_departures(int qid)
{
  return qid >= 0 && qid < SHAPE_QUEUES ? shaped[qid].bound_count : 0;
}

/* Long-run rate in bits per second between the first and the last held-back
   departure, from the charged bytes sent in between */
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

/* Worst deviation from the ideal cycle, early (which 0, negative) or late */
long long gm_shape_worst(int qid, int which)
{
  if (qid < 0 || qid >= SHAPE_QUEUES)
    return 0;
  return which ? shaped[qid].worst_late : shaped[qid].worst_early;
}
