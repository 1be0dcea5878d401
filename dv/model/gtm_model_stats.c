/* Reference model of the per-queue counters and their clear-on-read window */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gtm_model.h"
#include "gtm_model_core.h"

enum {
  QUEUES = 4096,
  COUNTERS = 4,
  EVENT_LAG = 64
};

enum { TX_PACKETS, TX_BYTES, DROPS, MARKS };

struct event_log {
  long long *cycles;
  long long *totals;
  int count;
  int capacity;
};

struct counter {
  long long total;
  long long returned;
  struct event_log log;
};

static struct {
  int num_queues;
  struct counter counters[QUEUES][COUNTERS];
  long long reads;
} st;

void gm_stats_build(int num_queues)
{
  st.num_queues = num_queues;
}

void gm_stats_reset(void)
{
  int qid, index;

  for (qid = 0; qid < QUEUES; qid++)
    for (index = 0; index < COUNTERS; index++) {
      struct counter *counter = &st.counters[qid][index];

      counter->total = 0;
      counter->returned = 0;
      counter->log.count = 0;
    }
}

static void count(long long cycle, int qid, int index, long long amount)
{
  struct counter *counter;
  struct event_log *log;

  if (qid < 0 || qid >= st.num_queues)
    return;
  counter = &st.counters[qid][index];
  counter->total += amount;
  log = &counter->log;
  if (log->count == log->capacity) {
    log->capacity = log->capacity ? 2 * log->capacity : 64;
    log->cycles = (long long *)realloc(log->cycles, (size_t)log->capacity * sizeof *log->cycles);
    log->totals = (long long *)realloc(log->totals, (size_t)log->capacity * sizeof *log->totals);
    if (log->cycles == NULL || log->totals == NULL) {
      printf("gm: out of memory\n");
      exit(1);
    }
  }
  log->cycles[log->count] = cycle;
  log->totals[log->count++] = counter->total;
}

/* Total of the events seen at or before the cycle */
static long long total_at(const struct counter *counter, long long cycle)
{
  int low = 0, high = counter->log.count;

  while (low < high) {
    int middle = (low + high) / 2;

    if (counter->log.cycles[middle] <= cycle)
      low = middle + 1;
    else
      high = middle;
  }
  return low == 0 ? 0 : counter->log.totals[low - 1];
}

void gm_stats_verdict(long long cycle, int qid, int code)
{
  if (code >= GMC_DROP_DISABLED)
    count(cycle, qid, DROPS, 1);
  else if (code == GMC_MARK)
    count(cycle, qid, MARKS, 1);
}

void gm_stats_sent(long long cycle, int qid, int length)
{
  count(cycle, qid, TX_PACKETS, 1);
  count(cycle, qid, TX_BYTES, length);
}

void gm_stats_departure_moved(long long cycle, int from, int to, int length)
{
  count(cycle, from, TX_PACKETS, -1);
  count(cycle, from, TX_BYTES, -length);
  gm_stats_sent(cycle, to, length);
}

void gm_stats_flushed(long long cycle, int qid, int amount)
{
  count(cycle, qid, DROPS, amount);
}

int gm_stats_write_error(int addr, int data, int expect_error)
{
  if (addr < 0x0C00 || addr > 0x0C3F || (addr & 3) != 0)
    return expect_error;
  if (addr == 0x0C00)
    return expect_error || (data & 0xFFFF) >= st.num_queues;
  return 1;
}

/*
 * One read of STATS_LOW and STATS_HIGH. The access phase of the STATS_LOW
 * read started at cycle start. Events up to start - 64 must be in the value,
 * and nothing seen after the read may be. The values of clearing reads add up,
 * and gm_stats_final checks the sum against every event.
 */
int gm_stats_read(long long cycle, long long start, int qid, int index, int clear, int low,
                  int high)
{
  struct counter *counter;
  long long value = (long long)((unsigned long long)(unsigned)high << 32 | (unsigned)low);
  long long least, most;
  static const char *names[] = {"TX_PACKETS", "TX_BYTES", "DROPS", "MARKS"};

  if (qid < 0 || qid >= st.num_queues || index < 0 || index >= COUNTERS) {
    gmc_error(cycle, "counter read of queue %d counter %d is outside the model", qid, index);
    return 1;
  }
  st.reads++;
  counter = &st.counters[qid][index];
  least = total_at(counter, start - EVENT_LAG) - counter->returned;
  most = counter->total - counter->returned;

  /* Transmissions count at the dequeue, before the model sees the packet */
  if (index == TX_PACKETS || index == TX_BYTES || index == DROPS)
    most = -1;
  if (value < least || (most >= 0 && value > most)) {
    gmc_error(cycle, "%s of queue %d reads %lld, the events give %lld to %lld", names[index], qid,
              value, least, most);
    if (clear)
      counter->returned += value;
    return 1;
  }
  if (clear)
    counter->returned += value;
  return 0;
}

/* At idle, after the last clearing read: every event was returned once */
int gm_stats_final(long long cycle, int qid, int index)
{
  struct counter *counter;
  static const char *names[] = {"TX_PACKETS", "TX_BYTES", "DROPS", "MARKS"};

  if (qid < 0 || qid >= st.num_queues || index < 0 || index >= COUNTERS)
    return 1;
  counter = &st.counters[qid][index];
  if (counter->returned != counter->total) {
    gmc_error(cycle, "%s of queue %d: the clearing reads returned %lld in all, the events give "
              "%lld", names[index], qid, counter->returned, counter->total);
    return 1;
  }
  return 0;
}

long long gm_stats_total(int qid, int index)
{
  if (qid < 0 || qid >= st.num_queues || index < 0 || index >= COUNTERS)
    return -1;
  return st.counters[qid][index].total;
}
