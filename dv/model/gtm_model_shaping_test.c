/* Hand-worked cases of the shaping and flow-control references */
#include <stdio.h>

#include "gtm_model.h"

#ifdef __cplusplus
extern "C" int gm_selftest_shaping(void);
#else
int gm_selftest_shaping(void);
#endif

enum { CELLS = 2048, QUEUES = 512, ONE_BYTE = 1 << 24 };

static int passed;
static int failed;
static long long now = 10;
static int next_seq = 1;

static void expect(int condition, const char *what)
{
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL: %s\n", what);
  }
}

static void write_reg(int addr, int data)
{
  now += 2;
  gm_apb_write(now, addr, data, 0xF, 0);
}

static void create(int qid, int port, int cls, int tag)
{
  write_reg(0x80, qid | port << 16 | cls << 24);
  write_reg(0x84, 1000);
  write_reg(0x90, 1 | tag << 8);
  now += 5;
  gm_cmd_cpl(now, (int)(0x80000000u | (unsigned)(tag << 16) | 1u << 8));
}

/* One admitted packet of (iport, prio) to qid in this cycle */
static void admit(int qid, int iport, int prio, int cells, int headroom)
{
  long long tuser = ((long long)(cells * 128) << 20) | ((long long)prio << 17) |
                    ((long long)iport << 13) | ((long long)qid << 1);
  long long adm = ((long long)qid << 23) | ((long long)iport << 19) | ((long long)prio << 16) |
                  ((long long)cells << 9) | (1LL << 6) | (1LL << 5) | headroom;

  gm_pkt_sent(now, next_seq++, tuser, 0);
  gm_adm(now, adm);
  gm_pfc_adm(now, adm);
}

static void release(int qid, int iport, int prio, int cells, int headroom)
{
  int rel = (qid << 17) | (iport << 13) | (prio << 10) | (cells << 3) | (headroom << 2) | 3;

  gm_rel(now, rel);
  gm_pfc_rel(now, rel);
}

/* End of a cycle with o_pfc_xoff of port 4 as given and every other port as the model has it */
static int xoff_cycle(int xoff4)
{
  long long words[2] = {0, 0};
  int errors, port, prio;

  for (port = 0; port < 16; port++)
    for (prio = 0; prio < 8; prio++)
      if (port == 4 ? (xoff4 >> prio) & 1 : gm_pfc_xoff_level(port, prio))
        words[port / 8] |= 1LL << (8 * (port % 8) + prio);
  errors = gm_pfc_xoff(now, words[0], words[1]);

  now++;
  return errors;
}

static void buckets(void)
{
  long long level;

  /* 1 Mb/s is 1/3400 bytes per cycle, 4,934.48 LSB */
  expect(gm_shape_rate_code(1.0e6) == 4934, "1 Mb/s rounds to 4934");
  expect(gm_shape_rate_code(100.0e9) == 493447529, "100 Gb/s rounds to 493447529");
  expect(gm_shape_rate_code(1.0e13) == (1 << 30) - 1, "rate code saturates at 30 bits");

  /* 64-byte packets plus 20 bytes overhead at 1 Mb/s: 84 x 2^24 / 4934 = 285,627.5 */
  level = gm_shape_refill(-84LL * ONE_BYTE, 4934, 285600, 84);
  expect(level == -135744, "refill of 285,600 cycles at 4934 leaves -135,744");
  expect(gm_shape_wait(-84LL * ONE_BYTE, 4934) == 285628, "wait rounds up to 285,628 cycles");
  expect(gm_shape_wait(0, 4934) == 0, "no wait at level zero");
  expect(gm_shape_refill(0, ONE_BYTE, 1000, 100) == 100LL * ONE_BYTE, "refill caps at the burst");
  expect(gm_shape_refill(-ONE_BYTE, 4934, 1LL << 40, 9216) == 9216LL * ONE_BYTE,
         "a very long idle is capped without overflow");
  expect(gm_shape_refill(5, 3, 2, 1) == 11, "refill is exact in the fraction bits");

  /* Elapsed time through a counter of 8 bits */
  expect(gm_shape_elapsed(5, 250, 8) == 11, "elapsed across the wrap of an 8-bit counter");
  expect(gm_shape_elapsed(1000, 10, 32) == 990, "elapsed without a wrap");
}

static void departures(void)
{
  int errors;

  /* One byte per cycle, burst 84, overhead 20, 64-byte packets. The first
     leaves with a full bucket, the second at once on the refill since, and
     the rest every 84 cycles from the second. */
  gm_shape_track(7, ONE_BYTE, 84, 20, 84LL * ONE_BYTE);
  errors = gm_errors();
  expect(gm_shape_departure(1000, 7, 64, 8) == 0, "first departure anchors");
  expect(gm_shape_departure(1002, 7, 64, 8) == 0, "second departure is within the burst");
  expect(gm_shape_departure(1090, 7, 64, 8) == 6, "third departure 6 cycles after 1084");
  expect(gm_errors() == errors, "departures within 8 cycles");
  expect(gm_shape_departure(1180, 7, 64, 8) == 12, "fourth departure 12 cycles after 1168");
  expect(gm_errors() == errors + 1, "a departure 12 cycles late is an error");
  expect(gm_shape_departure(1250, 7, 64, 8) == -2, "fifth departure 2 cycles before 1252");
  expect(gm_shape_bound_departures(7) == 3, "three held-back departures");

  /* 168 bytes between the held-back departures at 1090 and 1250 */
  expect(gm_shape_measured_bps(7) > 0.99999 * 168 * 8 * 425.0e6 / 160 &&
         gm_shape_measured_bps(7) < 1.00001 * 168 * 8 * 425.0e6 / 160,
         "rate from the observed cycles, 168 bytes in 160 cycles");
  expect(gm_shape_worst(7, 0) == -2 && gm_shape_worst(7, 1) == 12, "worst early and late");
}

static void pauses(void)
{
  int errors;

  /* The examples of the specification */
  expect(gm_pfc_pause_cycles(25000, 1) == 9 && gm_pfc_pause_cycles(100000, 1) == 3 &&
         gm_pfc_pause_cycles(200000, 1) == 2 && gm_pfc_pause_cycles(50000, 100) == 436 &&
         gm_pfc_pause_cycles(25000, 65535) == 570417, "pause lengths of the examples");
  expect(gm_pfc_exact_cycles(25000, 65535) > 570416.63 &&
         gm_pfc_exact_cycles(25000, 65535) < 570416.65, "exact time of 65,535 quanta at 25 Gb/s");

  /* Port 3 at its reset speed of 100 Gb/s: 10 quanta are 21.76 cycles, so a
     frame in cycle 100 pauses from 102 to 123 */
  gm_init(QUEUES, CELLS);
  gm_pfc_init(1, 1);
  gm_pfc_frame(100, 3, 5, 10);
  errors = gm_errors();
  gm_pfc_start(101, 3, 5, 1);
  gm_pfc_start(105, 3, 5, 2);
  gm_pfc_start(106, 3, 4, 3);
  expect(gm_errors() == errors && gm_pfc_stop_worst() == 5, "start 5 cycles after the frame");
  gm_pfc_start(113, 3, 5, 4);
  expect(gm_errors() == errors + 1, "start 13 cycles after the frame is late");
  expect(gm_pfc_paused(123, 3, 5) && !gm_pfc_paused(124, 3, 5), "pause state clear from 124");
  errors = gm_errors();
  gm_pfc_start(130, 3, 5, 5);
  expect(gm_errors() == errors && gm_pfc_lift_count(3, 1) == 1 &&
         gm_pfc_lift_latency(3, 1, 0) > 8.23 && gm_pfc_lift_latency(3, 1, 0) < 8.25,
         "start 8.24 cycles after the exact end at 121.76");

  /* Zero quanta resume, and a refresh that extends the pause */
  gm_pfc_frame(200, 3, 2, 1000);
  gm_pfc_frame(250, 3, 2, 0);
  gm_pfc_start(257, 3, 2, 6);
  expect(gm_pfc_lift_count(3, 2) == 1 && gm_pfc_lift_latency(3, 2, 1) == 7.0,
         "start 7 cycles after the resume");
  gm_pfc_frame(300, 3, 2, 10);
  gm_pfc_frame(315, 3, 2, 10);
  errors = gm_errors();
  gm_pfc_start(330, 3, 2, 7);
  expect(gm_errors() == errors + 1, "the refresh holds the pause to cycle 338");

  /* PAUSE_EN without priority 2, and a speed above the limit */
  expect(gm_apb_write(400, 0x14C, 0xFB000000 | 25000, 0xF, 0), "PORT_PFC write");
  gm_pfc_frame(410, 3, 2, 100);
  errors = gm_errors();
  gm_pfc_start(430, 3, 2, 8);
  expect(gm_errors() == errors && !gm_pfc_paused(411, 3, 2), "priority 2 not enabled");
  gm_pfc_frame(440, 3, 1, 1);
  expect(gm_pfc_paused(449, 3, 1) && !gm_pfc_paused(451, 3, 1), "one quantum at 25 Gb/s is 9 cycles");
  expect(gm_apb_write(460, 0x14C, 217600, 0xF, 1), "SPEED 217,600 refused");
  expect(!gm_apb_write(462, 0x14C, 217599, 0xF, 1), "SPEED 217,599 taken");
}

static void xoff(void)
{
  int errors;

  /* Priority 3 lossless in pool 1 with XOFF 50, XON 20 and headroom 40 */
  gm_init(QUEUES, CELLS);
  gm_pfc_init(1, 1);
  create(9, 1, 3, 1);
  write_reg(0x460, 1 | 0x100);
  write_reg(0x504, 100);
  write_reg(0x468, 50);
  write_reg(0x46C, 20);
  write_reg(0x470, 40);
  now += 4;
  xoff_cycle(0);

  errors = gm_errors();
  admit(9, 4, 3, 40, 0);
  expect(xoff_cycle(0) == 0 && !gm_pfc_xoff_level(4, 3), "40 cells stay below XOFF 50");
  admit(9, 4, 3, 10, 0);
  expect(xoff_cycle(0) == 0 && !gm_pfc_xoff_level(4, 3), "the decision counts from the next cycle");
  expect(xoff_cycle(0) == 0 && gm_pfc_xoff_level(4, 3), "50 cells reach XOFF");
  expect(xoff_cycle(0) == 1, "XOFF one cycle later is an error");
  expect(xoff_cycle(1 << 3) == 0, "XOFF seen");

  release(9, 4, 3, 10, 0);
  expect(xoff_cycle(1 << 3) == 0 && gm_pfc_xoff_level(4, 3), "40 cells hold XOFF above XON");
  release(9, 4, 3, 40, 0);
  expect(xoff_cycle(1 << 3) == 0 && !gm_pfc_xoff_level(4, 3), "the release counts at once");
  expect(xoff_cycle(0) == 0, "XON");

  /* Pool of 100 nearly full from two other ports, so port 4 goes to headroom
     far below its XOFF point */
  admit(9, 6, 3, 45, 0);
  xoff_cycle(0);
  admit(9, 7, 3, 45, 0);
  xoff_cycle(0);
  admit(9, 4, 3, 20, 1);
  xoff_cycle(0);
  xoff_cycle(0);
  expect(gm_pfc_xoff_level(4, 3) && !gm_pfc_xoff_level(6, 3), "headroom raises XOFF below XOFF");
  release(9, 4, 3, 20, 1);
  xoff_cycle(1 << 3);
  expect(!gm_pfc_xoff_level(4, 3), "XON once headroom is empty and S is at or below XON");
  expect(gm_errors() == errors + 1, "only the provoked XOFF error");

  /* XOFF of priority 3 lowered to 40 acts from the second cycle after the write */
  gm_apb_write(now, 0x468, 40, 0xF, 0);
  xoff_cycle(0);
  expect(!gm_pfc_xoff_level(6, 3), "old XOFF one cycle after the write");
  xoff_cycle(0);
  expect(gm_pfc_xoff_level(6, 3), "new XOFF from the second cycle after the write");

  /* Lossy priorities never ask */
  admit(9, 4, 0, 60, 0);
  xoff_cycle(0);
  xoff_cycle(0);
  expect(!gm_pfc_xoff_level(4, 0), "lossy priority 0 asks nothing");

  /* Without the unit the level stays low */
  gm_pfc_init(0, 1);
  admit(9, 4, 3, 30, 1);
  xoff_cycle(0);
  expect(xoff_cycle(0) == 0 && !gm_pfc_xoff_level(4, 3), "no XOFF where flow control is not built");
}

static void commands(void)
{
  int errors;

  gm_init(QUEUES, CELLS);
  gm_shape_built(1);
  errors = gm_errors();
  write_reg(0x88, 4095);
  write_reg(0x8C, 1 << 24 | 100);
  write_reg(0x80, 3 | 16 << 16);
  write_reg(0x84, 1 << 24);
  write_reg(0x90, 6 | 1 << 8);
  write_reg(0x80, 3 | 2 << 16 | 8 << 24);
  write_reg(0x90, 6 | 2 << 8);
  write_reg(0x84, 2 << 24);
  write_reg(0x90, 6 | 3 << 8);
  write_reg(0x84, 3 << 24);
  write_reg(0x90, 6 | 4 << 8);
  write_reg(0x88, 4096);
  write_reg(0x90, 6 | 5 << 8);
  write_reg(0x8C, 0);
  write_reg(0x80, QUEUES);
  write_reg(0x84, 0);
  write_reg(0x90, 6 | 6 << 8);
  write_reg(0x80, 7);
  write_reg(0x8C, 1 << 24);
  write_reg(0x90, 6 | 7 << 8);
  now += 4;
  /* Port 16 for the class, class 8, class 8 again, port 16 for the port,
     then a bad queue, the burst of zero and a good rate */
  gm_cmd_cpl(now++, (int)(0x80000000u | 1u << 16 | 6u << 8 | 4u));
  gm_cmd_cpl(now++, (int)(0x80000000u | 2u << 16 | 6u << 8 | 5u));
  gm_cmd_cpl(now++, (int)(0x80000000u | 3u << 16 | 6u << 8 | 5u));
  gm_cmd_cpl(now++, (int)(0x80000000u | 4u << 16 | 6u << 8 | 10u));
  gm_cmd_cpl(now++, (int)(0x80000000u | 5u << 16 | 6u << 8 | 0u));
  gm_cmd_cpl(now++, (int)(0x80000000u | 6u << 16 | 6u << 8 | 3u));
  gm_cmd_cpl(now++, (int)(0x80000000u | 7u << 16 | 6u << 8 | 11u));
  expect(gm_errors() == errors, "SET_SHAPER statuses in check order");
  expect(gm_apb_write(now, 0x1000, 1, 0xF, 1), "the shaper window refuses writes");
}

int gm_selftest_shaping(void)
{
  printf("gm shaping self-test: the model errors printed below are provoked on purpose\n");
  buckets();
  departures();
  pauses();
  xoff();
  commands();
  gm_pfc_report();
  printf("gm shaping self-test: %d passed, %d failed\n", passed, failed);
  return failed;
}
