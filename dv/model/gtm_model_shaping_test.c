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
  static const long long gaps_25g[7] = {1, 210, 419, 628, 837, 1046, 1256};
  int errors, k, exact;

  /* One byte per cycle, burst 84, overhead 20, 64-byte packets and an egress
     variation of 2. The first leaves with a full bucket that it empties, so
     the second is ideal one cycle later, then every 84 cycles. */
  gm_shape_track(7, ONE_BYTE, 84, 20, 84LL * ONE_BYTE, 2);
  errors = gm_errors();
  expect(gm_shape_departure(1000, 7, 64) == 0, "first departure anchors");
  expect(gm_shape_departure(1002, 7, 64) == 1, "second departure 1 cycle after I(1) = 1");
  expect(gm_shape_departure(1090, 7, 64) == 6, "third departure 6 cycles after I(2) = 84");
  expect(gm_errors() == errors, "departures within 8 plus 2 cycles");
  expect(gm_shape_departure(1180, 7, 64) == 12, "fourth departure 12 cycles after I(3) = 168");
  expect(gm_errors() == errors + 1, "a departure 12 cycles late is an error");
  expect(gm_shape_departure(1250, 7, 64) == -2, "fifth departure 2 cycles before I(4) = 252");
  expect(gm_errors() == errors + 1, "2 cycles early is within the egress variation");
  expect(gm_shape_departure(1335, 7, 64) == -1, "sixth departure 1 cycle before I(5) = 336");
  expect(gm_errors() == errors + 1, "1 cycle early is within the egress variation");
  expect(gm_shape_over_service(7) == 0, "504 bytes from cycle 1000 to 1335 are within the bucket");
  expect(gm_shape_departure(1417, 7, 64) == -3, "seventh departure 3 cycles before I(6) = 420");
  expect(gm_errors() == errors + 3 && gm_shape_over_service(7) == 1,
         "3 cycles early is an error, and 1 byte beyond the bucket");
  expect(gm_shape_bound_departures(7) == 5, "five held-back departures");

  /* 336 bytes between the held-back departures at 1090 and 1417 */
  expect(gm_shape_measured_bps(7) > 0.99999 * 336 * 8 * 425.0e6 / 327 &&
         gm_shape_measured_bps(7) < 1.00001 * 336 * 8 * 425.0e6 / 327,
         "rate from the observed cycles, 336 bytes in 327 cycles");
  expect(gm_shape_worst(7, 0) == -3 && gm_shape_worst(7, 1) == 12, "worst early and late");

  /* Off departures past the fifth of a queue are counted, not reported */
  gm_shape_track(8, ONE_BYTE, 84, 20, 84LL * ONE_BYTE, 2);
  errors = gm_errors();
  for (k = 0; k < 9; k++)
    gm_shape_departure(2000 + 100 * k, 8, 64);
  expect(gm_errors() == errors + 5 && gm_shape_worst(8, 1) == 84 + 8 * 16,
         "eight departures 100 cycles apart against ideal gaps of 84, five reported, the worst kept");
  gm_shape_untrack(8);

  /* The 25 Gb/s port example: 1,518-byte packets with overhead 20 against a
     burst of 1,538. Gaps of 209 cycles keep the fraction until one of 210. */
  gm_shape_track(8, 123361882, 1538, 20, 1538LL * ONE_BYTE, 0);
  errors = gm_errors();
  exact = gm_shape_departure(5000, 8, 1518) == 0;
  for (k = 0; k < 7; k++)
    exact = exact && gm_shape_departure(5000 + gaps_25g[k], 8, 1518) == 0;
  expect(exact && gm_errors() == errors, "25 Gb/s ideal times 1, 210, 419, 628, 837, 1046, 1256");
  expect(gm_shape_departure(5000 + 1256 + 210, 8, 1518) == 1, "the next gap is 209");

  /* 1 Mb/s with a full burst of 169 bytes: 169, 85 and 1 leave three at
     once, and the fourth waits for 83 bytes, 282,228 cycles after the first
     however the three were spaced */
  gm_shape_track(12, 4934, 169, 20, 169LL * ONE_BYTE, 0);
  errors = gm_errors();
  gm_shape_departure(100000, 12, 64);
  expect(gm_shape_departure(100002, 12, 64) == 1 && gm_shape_departure(100004, 12, 64) == 2,
         "the burst at the pace of the class");
  expect(gm_shape_departure(100000 + 282228, 12, 64) == 0 && gm_errors() == errors,
         "the fourth 282,228 cycles after the first");

  /* A queue that sent nothing since its start is not measured */
  gm_shape_track(9, ONE_BYTE, 84, 20, 84LL * ONE_BYTE, 0);
  expect(gm_shape_measured_bps(9) == 0.0 && gm_shape_bound_departures(9) == 0, "no departures, no rate");

  /* Metered: 64 and 1,000 bytes between the departures at 100 and 500 */
  gm_shape_meter(10, 4934, 2000, 20, 0);
  gm_shape_departure(100, 10, 44);
  gm_shape_departure(300, 10, 980);
  gm_shape_departure(500, 10, 64);
  expect(gm_shape_measured_bps(10) > 0.99999 * 1064 * 8 * 425.0e6 / 400 &&
         gm_shape_measured_bps(10) < 1.00001 * 1064 * 8 * 425.0e6 / 400,
         "metered rate, 1,064 bytes in 400 cycles");
  gm_shape_untrack(10);
  expect(gm_shape_departure(600, 10, 64) == 0 && gm_shape_bound_departures(10) == 2,
         "an untracked queue is not followed");

  /* One byte per cycle and a burst of 100: 252 bytes from 1000 to 1110 are
     40 beyond the 100 + 110 + 2 allowed, and the later pairs are within */
  gm_shape_meter(11, ONE_BYTE, 100, 20, 2);
  errors = gm_errors();
  gm_shape_departure(1000, 11, 64);
  gm_shape_departure(1020, 11, 64);
  gm_shape_departure(1100, 11, 64);
  expect(gm_errors() == errors, "168 bytes in 100 cycles are within the bucket");
  gm_shape_departure(1110, 11, 64);
  expect(gm_errors() == errors + 1 && gm_shape_over_service(11) == 1, "the fourth packet is over-service");
  gm_shape_departure(1240, 11, 64);
  expect(gm_errors() == errors + 1, "336 bytes from 1000 to 1240 are within the bucket again");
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

  /* The releases below stand for discards, so a flush of the queue runs */
  gm_cmds_build(1);
  write_reg(0x80, 9);
  write_reg(0x90, 4 | 2 << 8);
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
  gm_cmds_build(0);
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
