/* Reference model of WRED, the random number register and the ECN mark */
#include <stdio.h>
#include <stdlib.h>

#include "gtm_model.h"
#include "gtm_model_core.h"

enum {
  PROFILES = 8,
  SETTING_DELAY = 2,
  WRITE_RING = 64,
  FATE_RING = 1 << 16
};

#define LFSR_TAPS 0x80200003u
#define LFSR_RESET 0x00000001u

struct ramp {
  int min;
  int max;
  int slope;
  int enable;
  int mark_max;
};

struct wred_write {
  long long cycle;
  int addr;
  int data;
};

static struct {
  int built;
  struct ramp ramps[PROFILES];
  unsigned lfsr;
  struct wred_write writes[WRITE_RING];
  int write_head;
  int write_count;
  long long evaluations;
  int marked_seq[FATE_RING];
  signed char marked[FATE_RING];
  int marks_seen;
  int marks;
} wr;

void gm_wred_build(int built)
{
  wr.built = built;
}

void gm_wred_reset(void)
{
  int slot;

  for (slot = 0; slot < PROFILES; slot++) {
    wr.ramps[slot].min = 0;
    wr.ramps[slot].max = 0;
    wr.ramps[slot].slope = 0;
    wr.ramps[slot].enable = 0;
    wr.ramps[slot].mark_max = 0;
  }
  wr.lfsr = LFSR_RESET;
  wr.write_head = 0;
  wr.write_count = 0;
  for (slot = 0; slot < FATE_RING; slot++) {
    wr.marked_seq[slot] = -1;
    wr.marked[slot] = 0;
  }
}

/* Random number */

unsigned gm_lfsr_advance(unsigned state)
{
  int step;

  for (step = 0; step < 32; step++)
    state = (state >> 1) ^ ((state & 1u) ? LFSR_TAPS : 0u);
  return state;
}

int gm_wred_lfsr(void)
{
  return (int)wr.lfsr;
}

/* Ramp verdict for the random number r, as an adm_code_e value */
int gm_wred_ramp(int min, int max, int slope, int enable, int mark_max, int queue_cells, int ecn,
                 unsigned r)
{
  if (!enable)
    return GMC_ADMIT;
  if (queue_cells >= max)
    return ecn && mark_max ? GMC_MARK : GMC_DROP_WRED_MAX;
  if (queue_cells > min && (long long)(queue_cells - min) * slope > (long long)r)
    return ecn ? GMC_MARK : GMC_DROP_WRED;
  return GMC_ADMIT;
}

int gm_wred_decide(int profile, int queue_cells, int ecn)
{
  const struct ramp *ramp = &wr.ramps[profile & 7];

  if (!wr.built)
    return GMC_ADMIT;
  return gm_wred_ramp(ramp->min, ramp->max, ramp->slope, ramp->enable, ramp->mark_max,
                      queue_cells, ecn, wr.lfsr & 0xFFFFFu);
}

void gm_wred_evaluated(void)
{
  if (!wr.built)
    return;
  wr.lfsr = gm_lfsr_advance(wr.lfsr);
  wr.evaluations++;
}

/* Settings */

int gm_wred_write_error(int addr, int data, int expect_error)
{
  if (!wr.built || addr < 0x0600 || addr > 0x06FF || (addr & 3) != 0)
    return expect_error;
  if (addr == 0x0680)
    return expect_error || data == 0;
  return expect_error || addr > 0x0680;
}

void gm_wred_write(long long cycle, int addr, int data)
{
  struct wred_write *write;

  if (!wr.built || addr < 0x0600 || addr > 0x0680)
    return;
  if (wr.write_count == WRITE_RING) {
    gmc_error(cycle, "too many WRED writes in flight");
    return;
  }
  write = &wr.writes[(wr.write_head + wr.write_count) % WRITE_RING];
  write->cycle = cycle + SETTING_DELAY;
  write->addr = addr;
  write->data = data;
  wr.write_count++;
}

void gm_wred_settings(long long cycle)
{
  while (wr.write_count > 0 && wr.writes[wr.write_head].cycle <= cycle) {
    const struct wred_write *write = &wr.writes[wr.write_head];
    struct ramp *ramp = &wr.ramps[(write->addr - 0x0600) / 16 & 7];

    if (write->addr == 0x0680) {
      wr.lfsr = (unsigned)write->data;
    } else {
      switch (write->addr & 0xC) {
        case 0x0: ramp->min = write->data & 0x7FFF; break;
        case 0x4: ramp->max = write->data & 0x7FFF; break;
        case 0x8: ramp->slope = write->data & 0xFFFF; break;
        default:
          ramp->enable = write->data & 1;
          ramp->mark_max = write->data >> 1 & 1;
          break;
      }
    }
    wr.write_head = (wr.write_head + 1) % WRITE_RING;
    wr.write_count--;
  }
}

/* Marks */

void gm_wred_fate(int seq, int marked)
{
  int slot = seq & (FATE_RING - 1);

  wr.marked_seq[slot] = seq;
  wr.marked[slot] = (signed char)marked;
  wr.marks += marked != 0;
}

void gm_wred_copy_marked(void)
{
  wr.marks++;
}

int gm_marks(void)
{
  return wr.marks;
}

int gm_ecn_seen(long long cycle, int port, int seq, int marked)
{
  int slot = seq & (FATE_RING - 1);
  int expected = gm_mcast_copy_marked(seq, port);

  if (expected < 0)
    expected = wr.marked_seq[slot] == seq ? wr.marked[slot] : -1;
  if (expected < 0) {
    gmc_error(cycle, "ECN check of seq %d on port %d: the model has no verdict for it", seq, port);
    return 1;
  }
  wr.marks_seen += marked == 1;
  if (marked != expected) {
    gmc_error(cycle, "seq %d left port %d %s, but its verdict was %s", seq, port,
              marked ? "marked CE" : "unmarked", expected ? "admit and mark" : "admit");
    return 1;
  }
  return 0;
}

int gm_marks_seen(void)
{
  return wr.marks_seen;
}

/* IPv4 header checksum, full and after setting ECN to 11 as the egress does */

int gm_ipv4_checksum(const unsigned char *header, int length)
{
  unsigned sum = 0;
  int index;

  for (index = 0; index + 1 < length; index += 2)
    if (index != 10)
      sum += (unsigned)header[index] << 8 | header[index + 1];
  while (sum >> 16)
    sum = (sum & 0xFFFF) + (sum >> 16);
  return (int)(~sum & 0xFFFF);
}

int gm_ipv4_mark_checksum(int checksum, int ecn)
{
  unsigned sum = (~(unsigned)checksum & 0xFFFF) + (unsigned)(3 - (ecn & 3));

  while (sum >> 16)
    sum = (sum & 0xFFFF) + (sum >> 16);
  return (int)(~sum & 0xFFFF);
}
