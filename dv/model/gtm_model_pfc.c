/* Reference of priority flow control: pause state, expiry and XOFF/XON */
#include <stdio.h>
#include <string.h>

#include "gtm_model.h"

enum {
  PFC_PORTS = 16,
  PFC_PRIOS = 8,
  QUANTUM_UNITS = 217600,
  SPEED_MAX = 217599,
  SPEED_RESET = 100000,
  STOP_BOUND = 12,
  STATE_DELAY = 2,
  XOFF_SETTING_DELAY = 2,
  SETTING_RING = 64
};

enum lift_kind { LIFT_NONE, LIFT_EXPIRY, LIFT_RESUME };

/* The pause state of a frame of cycle t holds from t + 2 to before clear */
struct pause {
  int paused;
  int uncertain;
  long long first_frame;
  long long clear;
  double exact_end;
  enum lift_kind lift;
  double lift_time;
  int lift_pending;
};

struct lift_stats {
  int count;
  double low;
  double high;
};

struct setting {
  long long cycle;
  int prio;
  int field;
  int value;
};

struct pfc_model {
  int built;
  int speed[PFC_PORTS];
  int pause_enable[PFC_PORTS];
  struct pause pause[PFC_PORTS][PFC_PRIOS];
  struct lift_stats lifts[PFC_PORTS][3];
  int frames;
  int pauses;
  int starts_checked;
  long long stop_worst;
  int stop_count;
  int late_starts;

  /* XOFF settings as the flow-control unit sees them */
  int xoff[PFC_PRIOS];
  int xon[PFC_PRIOS];
  int lossless[PFC_PRIOS];
  struct setting settings[SETTING_RING];
  int setting_head;
  int setting_count;

  int xoff_check;
  int level[PFC_PORTS][PFC_PRIOS];
  int descriptors[PFC_PORTS][PFC_PRIOS];
  int adm_lossless;
  long long evaluated;
  int adm_cells;
  int adm_port;
  int adm_prio;
  int adm_headroom;
  long long adm_cycle;
  int xoff_rises;
  int xoff_mismatches;
};

static struct pfc_model pfc;

void gm_pfc_reset(long long cycle)
{
  int port, prio;

  memset(pfc.pause, 0, sizeof pfc.pause);
  memset(pfc.level, 0, sizeof pfc.level);
  memset(pfc.descriptors, 0, sizeof pfc.descriptors);
  for (port = 0; port < PFC_PORTS; port++) {
    pfc.speed[port] = SPEED_RESET;
    pfc.pause_enable[port] = 0xFF;
  }
  for (prio = 0; prio < PFC_PRIOS; prio++) {
    pfc.xoff[prio] = gm_prio_xoff(prio);
    pfc.xon[prio] = gm_prio_xon(prio);
    pfc.lossless[prio] = 0;
  }
  pfc.setting_count = 0;
  pfc.evaluated = cycle;
  pfc.adm_cycle = -1;
}

void gm_pfc_init(int built, int xoff_check)
{
  memset(&pfc, 0, sizeof pfc);
  pfc.built = built;
  pfc.xoff_check = xoff_check;
  pfc.stop_worst = -1;
  gm_pfc_reset(0);
}

/* Cycles n of a pause of quanta at speed: the exact time rounded up */
long long gm_pfc_pause_cycles(int speed, int quanta)
{
  if (speed <= 0)
    return -1;
  return ((long long)quanta * QUANTUM_UNITS + speed - 1) / speed;
}

double gm_pfc_exact_cycles(int speed, int quanta)
{
  return speed <= 0 ? -1.0 : (double)quanta * QUANTUM_UNITS / speed;
}

static void lift(struct pause *pause, enum lift_kind kind, double time)
{
  pause->paused = 0;
  pause->lift = pause->uncertain ? LIFT_NONE : kind;
  pause->lift_time = time;
  pause->lift_pending = !pause->uncertain && kind != LIFT_NONE;
  pause->uncertain = 0;
}

/* An expired pause is timed from its exact end, so that the latency to the
   next start, less that of a zero-quanta frame, is the expiry's error */
static struct pause *pause_at(long long cycle, int port, int prio)
{
  struct pause *pause = &pfc.pause[port][prio];

  if (pause->paused && cycle >= pause->clear)
    lift(pause, LIFT_EXPIRY, pause->exact_end);
  return pause;
}

/* Register writes the unit takes: PORT_PFC, and the XOFF settings */
int gm_pfc_write_refused(int addr, int data)
{
  return pfc.built && addr >= 0x140 && addr < 0x180 && (data & 0x3FFFF) > SPEED_MAX;
}

void gm_pfc_apb_write(long long cycle, int addr, int data)
{
  struct setting *setting;
  int port, prio;

  if (addr >= 0x140 && addr < 0x180) {
    if (!pfc.built)
      return;
    port = (addr - 0x140) / 4;
    for (prio = 0; prio < PFC_PRIOS; prio++) {
      struct pause *pause = pause_at(cycle, port, prio);

      if (pause->paused && !((data >> (24 + prio)) & 1))
        lift(pause, LIFT_NONE, (double)cycle);
      else if (pause->paused && (data & 0x3FFFF) != pfc.speed[port])
        pause->uncertain = 1;
    }
    pfc.speed[port] = data & 0x3FFFF;
    pfc.pause_enable[port] = (data >> 24) & 0xFF;
    return;
  }
  if (addr < 0x400 || addr >= 0x500 || (addr & 0x1F) == 0x04 || (addr & 0x1F) > 0x0C)
    return;
  if (pfc.setting_count == SETTING_RING) {
    gm_report_error(cycle, "too many flow-control setting writes in flight");
    return;
  }
  setting = &pfc.settings[(pfc.setting_head + pfc.setting_count++) % SETTING_RING];
  setting->cycle = cycle + XOFF_SETTING_DELAY;
  setting->prio = (addr - 0x400) / 32;
  setting->field = addr & 0x1F;
  setting->value = setting->field == 0 ? (data >> 8) & 1 : data & 0x7FFF;
}

void gm_pfc_frame(long long cycle, int port, int prio, int quanta)
{
  struct pause *pause;

  if (!pfc.built || port < 0 || port >= PFC_PORTS || prio < 0 || prio >= PFC_PRIOS)
    return;
  if (!((pfc.pause_enable[port] >> prio) & 1))
    return;
  pause = pause_at(cycle, port, prio);
  pfc.frames++;
  if (quanta == 0) {
    if (pause->paused)
      lift(pause, LIFT_RESUME, (double)cycle);
    return;
  }
  if (pfc.speed[port] == 0) {
    pause->uncertain = 1;
    pause->clear = 1LL << 62;
  } else {
    pause->uncertain = 0;
    pause->clear = cycle + gm_pfc_pause_cycles(pfc.speed[port], quanta) + STATE_DELAY;
  }

  /* A frame that comes after the old state cleared starts a new pause with
     its own stop bound */
  if (!pause->paused) {
    pause->first_frame = cycle;
    pfc.pauses++;
  }
  pause->paused = 1;
  pause->lift_pending = 0;
  pause->exact_end = (double)cycle + gm_pfc_exact_cycles(pfc.speed[port], quanta);
}

int gm_pfc_paused(long long cycle, int port, int prio)
{
  if (port < 0 || port >= PFC_PORTS || prio < 0 || prio >= PFC_PRIOS)
    return 0;
  return pause_at(cycle, port, prio)->paused;
}

static void add_lift(int port, enum lift_kind kind, double latency)
{
  struct lift_stats *stats = &pfc.lifts[port][kind];

  if (stats->count == 0 || latency < stats->low)
    stats->low = latency;
  if (stats->count == 0 || latency > stats->high)
    stats->high = latency;
  stats->count++;
}

/* First beat of a packet of class prio on port, in the cycle it leaves */
int gm_pfc_start(long long cycle, int port, int prio, int seq)
{
  struct pause *pause;
  int errors = gm_errors();

  if (port < 0 || port >= PFC_PORTS || prio < 0 || prio >= PFC_PRIOS)
    return 0;
  pause = pause_at(cycle, port, prio);
  pfc.starts_checked++;
  if (pause->paused) {
    long long since = cycle - pause->first_frame;

    if (since > STOP_BOUND) {
      pfc.late_starts++;
      gm_report_error(cycle, "seq %d of class %d started on port %d %lld cycles after the pause "
                      "frame of cycle %lld, bound %d", seq, prio, port, since, pause->first_frame,
                      STOP_BOUND);
    } else {
      pfc.stop_count++;
      if (since > pfc.stop_worst)
        pfc.stop_worst = since;
    }
  } else if (pause->lift_pending) {
    pause->lift_pending = 0;
    add_lift(port, pause->lift, (double)cycle - pause->lift_time);
  }
  return gm_errors() - errors;
}

/* Latest first beat of a paused class after its frame, within the bound */
long long gm_pfc_stop_worst(void)
{
  return pfc.stop_worst;
}

int gm_pfc_stop_count(void)
{
  return pfc.stop_count;
}

int gm_pfc_late_starts(void)
{
  return pfc.late_starts;
}

/* Cycles from the end of a pause to the next first beat of its class. Kind 1
   is an expiry, timed from the exact quanta time, and kind 2 a zero-quanta
   frame, timed from the frame. Which 0 gives the lowest, 1 the highest. */
int gm_pfc_lift_count(int port, int kind)
{
  return port >= 0 && port < PFC_PORTS && kind > 0 && kind < 3 ? pfc.lifts[port][kind].count : 0;
}

double gm_pfc_lift_latency(int port, int kind, int which)
{
  const struct lift_stats *stats;

  if (gm_pfc_lift_count(port, kind) == 0)
    return -1.0;
  stats = &pfc.lifts[port][kind];
  return which ? stats->high : stats->low;
}

void gm_pfc_lift_clear(void)
{
  memset(pfc.lifts, 0, sizeof pfc.lifts);
}

/* Admission decision of this cycle, which the level of the next cycle does
   not see yet */
void gm_pfc_adm(long long cycle, long long adm)
{
  int code = (gm_expected_verdict() >> 1) & 0xF;

  pfc.adm_cycle = -1;
  if (code != 0 && code != 1)
    return;
  pfc.adm_cycle = cycle;
  pfc.adm_cells = (int)((adm >> 9) & 0x7F);
  pfc.adm_prio = (int)((adm >> 16) & 7);
  pfc.adm_port = (int)((adm >> 19) & 0xF);
  pfc.adm_headroom = gm_expected_verdict() & 1;
  pfc.adm_lossless = gm_prio_lossless(pfc.adm_prio);
  pfc.descriptors[pfc.adm_port][pfc.adm_prio] += pfc.adm_lossless;
}

/* Release of this cycle: a queue share of a lossless priority gives back
   its descriptor */
void gm_pfc_rel(long long cycle, int rel)
{
  int prio = (rel >> 10) & 7;
  int port = (rel >> 13) & 0xF;

  (void)cycle;
  if (((rel >> 1) & 1) && gm_prio_lossless(prio) && pfc.descriptors[port][prio] > 0)
    pfc.descriptors[port][prio]--;
}

static void apply_settings(long long cycle)
{
  while (pfc.setting_count > 0 && pfc.settings[pfc.setting_head].cycle <= cycle) {
    const struct setting *setting = &pfc.settings[pfc.setting_head];

    if (setting->field == 0x00)
      pfc.lossless[setting->prio] = setting->value;
    else if (setting->field == 0x08)
      pfc.xoff[setting->prio] = setting->value;
    else
      pfc.xon[setting->prio] = setting->value;
    pfc.setting_head = (pfc.setting_head + 1) % SETTING_RING;
    pfc.setting_count--;
  }
}

/* Levels of cycle + 1 from the counts after the release of this cycle and
   before its decision */
static void evaluate(long long cycle)
{
  int port, prio;

  apply_settings(cycle + 1);
  for (port = 0; port < PFC_PORTS; port++)
    for (prio = 0; prio < PFC_PRIOS; prio++) {
      int shared = gm_shared_cells(port, prio);
      int headroom = gm_headroom_cells(port, prio);
      int descriptors = pfc.descriptors[port][prio];
      int level = pfc.level[port][prio];

      if (pfc.adm_cycle == cycle && pfc.adm_port == port && pfc.adm_prio == prio) {
        if (pfc.adm_headroom)
          headroom -= pfc.adm_cells;
        else
          shared -= pfc.adm_cells;
        descriptors -= pfc.adm_lossless;
      }

      /* Lossless descriptors only matter for multicast copies, which hold
         descriptors without cells of their own */
      if (!pfc.built || !pfc.lossless[prio])
        level = 0;
      else if (headroom > 0 || shared >= pfc.xoff[prio] || descriptors >= pfc.xoff[prio])
        level = 1;
      else if (headroom == 0 && shared <= pfc.xon[prio] && descriptors <= pfc.xon[prio])
        level = 0;
      pfc.xoff_rises += level && !pfc.level[port][prio];
      pfc.level[port][prio] = level;
    }
  pfc.evaluated = cycle + 1;
}

int gm_pfc_xoff_level(int port, int prio)
{
  return port >= 0 && port < PFC_PORTS && prio >= 0 && prio < PFC_PRIOS ? pfc.level[port][prio] : 0;
}

int gm_pfc_xoff_rises(void)
{
  return pfc.xoff_rises;
}

int gm_pfc_xoff_mismatches(void)
{
  return pfc.xoff_mismatches;
}

/* Called once per cycle, after the occupancy events of the cycle, with
   o_pfc_xoff of the cycle packed as 16 ports of 8 bits in two words. The
   levels compared are those the model evaluated in the cycle before. */
int gm_pfc_xoff(long long cycle, long long xoff_low, long long xoff_high)
{
  int errors = gm_errors();
  int port, prio;

  for (port = 0; port < PFC_PORTS; port++) {
    long long word = port < 8 ? xoff_low : xoff_high;
    int bits = (int)((word >> (8 * (port % 8))) & 0xFF);

    for (prio = 0; prio < PFC_PRIOS; prio++) {
      int seen = (bits >> prio) & 1;

      if (!pfc.xoff_check || pfc.evaluated != cycle || seen == pfc.level[port][prio])
        continue;
      pfc.xoff_mismatches++;
      gm_report_error(cycle, "o_pfc_xoff[%d][%d] is %d, expected %d (S %d, H %d, XOFF %d, XON %d, "
                      "lossless %d)", port, prio, seen, pfc.level[port][prio],
                      gm_shared_cells(port, prio), gm_headroom_cells(port, prio), pfc.xoff[prio],
                      pfc.xon[prio], pfc.lossless[prio]);
    }
  }
  evaluate(cycle);
  return gm_errors() - errors;
}

void gm_pfc_report(void)
{
  printf("gm pfc: %d frames, %d pauses, %d starts, %d late starts, latest start %lld cycles after "
         "its frame, %d XOFF rises, %d XOFF mismatches\n", pfc.frames, pfc.pauses,
         pfc.starts_checked, pfc.late_starts, pfc.stop_worst, pfc.xoff_rises,
         pfc.xoff_mismatches);
  fflush(stdout);
}
