/* Unit check of the reference model's admission arithmetic and scoreboard */
#include <stdio.h>

#include "gtm_model.h"

#ifdef __cplusplus
extern "C" int gm_selftest(void);
extern "C" int gm_selftest_shaping(void);
#else
int gm_selftest(void);
int gm_selftest_shaping(void);
#endif

enum { CELLS = 2048, QUEUES = 512 };

static int passed;
static int failed;
static long long now = 10;
static int next_seq;

static void expect(int condition, const char *what)
{
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL: %s\n", what);
  }
}

static long long adm_record(int qid, int iport, int prio, int cells, int code, int headroom)
{
  return ((long long)qid << 23) | ((long long)iport << 19) | ((long long)prio << 16) |
         ((long long)cells << 9) | (1LL << 6) | (1LL << 5) | ((long long)code << 1) | headroom;
}

static int rel_record(int qid, int iport, int prio, int cells, int headroom)
{
  return (qid << 17) | (iport << 13) | (prio << 10) | (cells << 3) | (headroom << 2) | 3;
}

static long long tuser(int qid, int iport, int prio, int length)
{
  return ((long long)length << 20) | ((long long)prio << 17) | ((long long)iport << 13) |
         ((long long)qid << 1);
}

static int write_reg(int addr, int data)
{
  now += 2;
  return gm_apb_write(now, addr, data, 0xF, 0);
}

static int create(int qid, int port, int cls, int quantum, int profile, int tag)
{
  write_reg(0x80, qid | port << 16 | cls << 24);
  write_reg(0x84, quantum | profile << 16);
  write_reg(0x90, 1 | tag << 8);
  now += 5;
  return gm_cmd_cpl(now, (int)(0x80000000u | (unsigned)(tag << 16) | 1u << 8));
}

/* Sends one packet and reports the given verdict, returns whether it matched */
static int packet(int qid, int iport, int prio, int length, int code, int headroom)
{
  int cells = (length + 127) / 128;

  gm_pkt_sent(now++, next_seq++, tuser(qid, iport, prio, length), 0);
  return gm_adm(now++, adm_record(qid, iport, prio, cells, code, headroom));
}

static void feature_selftest(void);
static void mcast_selftest(void);
static void pairing_selftest(void);

int gm_selftest(void)
{
  int errors, i, seq0;

  printf("gm self-test: the model errors printed below are provoked on purpose\n");
  gm_init(QUEUES, CELLS);

  /* Queue life */
  expect(packet(5, 0, 0, 100, 2, 0), "disabled before create");
  write_reg(0x80, 5 | 2 << 16 | 3 << 24);
  write_reg(0x84, 1000);
  write_reg(0x90, 1 | 7 << 8);
  expect(packet(5, 0, 0, 100, 2, 0), "disabled allowed while create runs");
  seq0 = next_seq;
  expect(packet(5, 0, 0, 100, 0, 0), "admit allowed while create runs");
  expect(!packet(5, 0, 0, 100, 2, 0), "disabled refused once seen live");
  gm_rel(now++, rel_record(5, 0, 0, 1, 0));
  errors = gm_errors();
  expect(gm_cmd_cpl(now++, (int)(0x80000000u | 7u << 16 | 1u << 8)) == 0, "create completes OK");
  expect(create(5, 2, 3, 1000, 0, 8) != 0 && gm_errors() > errors, "second create must be QUEUE_LIVE");
  errors = gm_errors();
  expect(create(600, 0, 0, 1000, 0, 9) != 0 && gm_errors() > errors, "queue 600 must be BAD_QUEUE");

  /* A create pushed behind a delete runs once the delete is done */
  gm_init(QUEUES, CELLS);
  gm_cmds_build(1);
  create(20, 1, 0, 1000, 0, 1);
  write_reg(0x80, 20);
  write_reg(0x90, 3 | 2 << 8);
  write_reg(0x80, 20 | 1 << 16);
  write_reg(0x84, 1000);
  write_reg(0x90, 1 | 3 << 8);
  expect(packet(20, 0, 0, 100, 2, 0), "disabled once the delete runs");
  expect(packet(20, 0, 0, 100, 0, 0), "admit once the create behind the delete runs");
  gm_rel(now++, rel_record(20, 0, 0, 1, 0));
  expect(packet(20, 0, 0, 100, 0, 0), "admit after the create behind the delete");
  gm_rel(now++, rel_record(20, 0, 0, 1, 0));
  expect(!packet(20, 0, 0, 100, 2, 0), "disabled refused after the create behind the delete");
  expect(gm_cmd_cpl(now++, (int)(0x80000000u | 2u << 16 | 3u << 8)) == 0, "delete completes OK");
  expect(gm_cmd_cpl(now++, (int)(0x80000000u | 3u << 16 | 1u << 8)) == 0, "create completes OK");

  /* A create pushed ahead of a delete */
  gm_init(QUEUES, CELLS);
  write_reg(0x80, 21 | 1 << 16);
  write_reg(0x84, 1000);
  write_reg(0x90, 1 | 4 << 8);
  write_reg(0x80, 21);
  write_reg(0x90, 3 | 5 << 8);
  expect(packet(21, 0, 0, 100, 2, 0), "disabled before the create ahead of the delete");
  expect(packet(21, 0, 0, 100, 0, 0), "admit once that create runs");
  gm_rel(now++, rel_record(21, 0, 0, 1, 0));
  expect(packet(21, 0, 0, 100, 0, 0), "admit until the delete starts");
  gm_rel(now++, rel_record(21, 0, 0, 1, 0));
  expect(packet(21, 0, 0, 100, 2, 0), "disabled once the delete starts");
  expect(!packet(21, 0, 0, 100, 0, 0), "admit refused once the delete was seen");
  expect(gm_cmd_cpl(now++, (int)(0x80000000u | 4u << 16 | 1u << 8)) == 0, "create completes OK");
  expect(gm_cmd_cpl(now++, (int)(0x80000000u | 5u << 16 | 3u << 8)) == 0, "delete completes OK");
  gm_cmds_build(0);

  /* Drop counting, each packet once */
  gm_init(QUEUES, CELLS);
  gm_pkt_sent(now++, next_seq++, tuser(9, 0, 0, 0), 1);
  gm_pkt_sent(now++, next_seq++, tuser(9, 0, 0, 300), 1);
  gm_adm(now++, adm_record(9, 0, 0, 3, 2, 0));
  create(9, 0, 0, 1000, 0, 1);
  gm_pkt_sent(now++, next_seq++, tuser(9, 0, 0, 300), 1);
  gm_adm(now++, adm_record(9, 0, 0, 3, 0, 0));
  gm_rel(now++, rel_record(9, 0, 0, 3, 0));
  expect(gm_malformed() == 3 && gm_dropped(-1) == 1 && gm_drop_count() == 3,
         "three malformed packets make three drops");
  expect(gm_outstanding() == 0 && gm_final(now) == 0, "malformed packets need not leave");

  /* Buffer, alpha and the setting delay */
  gm_init(QUEUES, CELLS);
  create(1, 0, 0, 1000, 1, 1);
  create(2, 0, 0, 1000, 0, 2);
  now += 10;
  expect(packet(1, 0, 0, 9216, 0, 0), "72 cells under alpha 8");
  now += 2;
  gm_apb_write(now, 0x584, 0, 0xF, 0);
  gm_pkt_sent(now, next_seq++, tuser(1, 0, 0, 4096), 0);
  expect(gm_adm(now + 2, adm_record(1, 0, 0, 32, 0, 0)), "old alpha two cycles after the write");
  gm_pkt_sent(now + 2, next_seq++, tuser(1, 0, 0, 128), 0);
  expect(gm_adm(now + 3, adm_record(1, 0, 0, 1, 5, 0)), "alpha 1/64 from the third cycle");
  now += 4;
  expect(gm_queue_cells(1) == 104, "Q[1] holds 104 cells");
  expect(packet(2, 0, 0, 4096, 0, 0), "queue 2 under (2048-104)/64");
  expect(!gm_apb_write(now, 0x584, 10, 0xF, 0), "alpha 10 must be refused");
  expect(gm_apb_write(now + 2, 0x584, 10, 0xF, 1), "alpha 10 refused with pslverr");
  expect(gm_apb_write(now + 4, 0x0C00, 1, 0xF, 0), "reserved range takes writes");
  expect(gm_apb_write(now + 6, 0x0414, 1, 0xF, 1), "unmapped word refuses writes");
  now += 8;

  /* Lossless priority 3 in pool 1 */
  write_reg(0x460, 1 | 0x100);
  write_reg(0x504, 100);
  write_reg(0x468, 50);
  write_reg(0x470, 80);
  now += 4;
  expect(packet(2, 4, 3, 40 * 128, 0, 0), "lossless into the shared pool");
  expect(packet(2, 4, 3, 40 * 128, 0, 1), "lossless into headroom");
  expect(packet(2, 4, 3, 40 * 128, 0, 1), "headroom full to the cell");
  expect(packet(2, 4, 3, 40 * 128, 8, 0), "headroom overflow");
  expect(packet(2, 5, 3, 40 * 128, 0, 0), "another port into the shared pool");

  errors = gm_errors();
  write_reg(0x460, 2 | 0x100);
  write_reg(0x460, 1 | 0x100);
  now += 4;
  gm_check_idle(now, 0);
  expect(gm_errors() >= errors + 2, "pool of a priority changed while it holds cells");

  /* LLR = (100 - 80) + 16 * 132 - 80 = 2052 >= 2048 - 7 */
  write_reg(0x470, 132);
  now += 4;
  expect(packet(2, 0, 0, 128, 7, 0), "lossy held off the lossless reserve");
  write_reg(0x470, 80);
  now += 4;
  expect(packet(2, 0, 0, 128, 0, 0), "lossy admitted again");
  expect(!packet(2, 0, 0, 128, 4, 0), "wrong verdict is reported");
  errors = gm_errors();
  gm_pkt_sent(now++, next_seq++, tuser(2, 0, 0, 128), 0);
  gm_adm(now++, adm_record(2, 0, 0, 2, 0, 0));
  expect(gm_errors() == errors + 1 && gm_outstanding() > 0, "request differs from the sent packet");

  /* Releases, as discards of a flush that runs */
  gm_cmds_build(1);
  write_reg(0x80, 2);
  write_reg(0x90, 4 | 9 << 8);
  errors = gm_errors();
  gm_rel(now++, rel_record(2, 4, 3, 40, 1));
  gm_rel(now++, rel_record(2, 4, 3, 40, 1));
  gm_rel(now++, rel_record(2, 4, 3, 40, 0));
  gm_rel(now++, rel_record(2, 5, 3, 40, 0));
  expect(gm_errors() == errors, "releases of admitted packets");
  gm_rel(now++, rel_record(2, 5, 3, 40, 0));
  expect(gm_errors() > errors, "release of nothing is an error");
  gm_cmds_build(0);

  /* Order at egress */
  gm_init(QUEUES, CELLS);
  create(3, 4, 0, 1500, 0, 1);
  create(4, 4, 0, 1500, 0, 2);
  seq0 = next_seq;
  for (i = 0; i < 4; i++)
    packet(3 + (i & 1), 1, 0, 200 + i, 0, 0);
  errors = gm_errors();
  gm_pkt_recv(now, 4, seq0, 3, 200, 1);
  gm_pkt_recv(now + 1, 4, seq0 + 1, 4, 201, 1);
  gm_rel(now + 2, rel_record(3, 1, 0, 2, 0));
  gm_rel(now + 3, rel_record(4, 1, 0, 2, 0));
  now += 4;
  expect(gm_errors() == errors, "first packets of each queue, released 2 cycles after they left");
  gm_pkt_recv(now++, 4, seq0 + 1, 4, 201, 1);
  expect(gm_errors() == errors + 1, "a packet leaving twice");
  expect(gm_outstanding() == 2, "two packets not left");
  gm_pkt_recv(now, 3, seq0 + 3, 4, 203, 1);
  gm_rel(now + 2, rel_record(4, 1, 0, 2, 0));
  now += 3;
  expect(gm_errors() == errors + 2, "a packet on the wrong port");
  errors = gm_errors();
  expect(gm_final(now) == 2, "seq0 + 2 never left and was never released");
  gm_pkt_recv(now, 4, seq0 + 2, 3, 202, 1);
  gm_rel(now + 2, rel_record(3, 1, 0, 2, 0));
  now += 3;
  expect(gm_final(now) == 0 && gm_check_idle(now, CELLS) == 0, "idle and every packet accounted");
  expect(gm_outstanding() == 0, "nothing outstanding at the end");
  expect(gm_check_idle(now, CELLS - 1) == 1, "a lost cell is reported");

  /* Egress releases of unicast packets */
  gm_init(QUEUES, CELLS);
  create(3, 4, 0, 1500, 0, 1);
  seq0 = next_seq;
  packet(3, 1, 0, 200, 0, 0);
  packet(3, 1, 0, 200, 0, 0);
  packet(3, 2, 0, 200, 0, 0);
  errors = gm_errors();
  gm_pkt_recv(now, 4, seq0, 3, 200, 1);
  gm_rel(now + 3, rel_record(3, 1, 0, 2, 0));
  now += 4;
  expect(gm_errors() == errors + 1, "a release one cycle late is reported");
  errors = gm_errors();
  gm_pkt_recv(now, 4, seq0 + 1, 3, 200, 1);
  gm_rel(now + 2, rel_record(3, 2, 0, 2, 0));
  now += 3;
  expect(gm_errors() > errors, "the release 2 cycles after a last beat must be that packet's");
  gm_init(QUEUES, CELLS);
  create(3, 4, 0, 1500, 0, 1);
  seq0 = next_seq;
  packet(3, 1, 0, 200, 0, 0);
  gm_pkt_sent(now++, next_seq++, tuser(3, 1, 0, 200), 1);
  gm_adm(now++, adm_record(3, 1, 0, 2, 0, 0));
  errors = gm_errors();
  gm_rel(now++, rel_record(3, 1, 0, 2, 0));
  gm_pkt_recv(now, 4, seq0, 3, 200, 1);
  gm_rel(now + 2, rel_record(3, 1, 0, 2, 0));
  now += 3;
  expect(gm_errors() == errors && gm_final(now) == 0 && gm_check_idle(now, CELLS) == 0,
         "a discard taken for a packet that then leaves goes to the alike malformed one");

  /* Fairness */
  gm_init(QUEUES, CELLS);
  create(10, 1, 2, 1000, 0, 1);
  create(11, 1, 2, 2000, 0, 2);
  seq0 = next_seq;
  for (i = 0; i < 300; i++)
    packet(10 + (i % 3 != 0), 0, 0, 500, 0, 0);
  gm_fair_begin(now);
  gm_fair_add(10);
  gm_fair_add(11);
  for (i = 0; i < 240; i++)
    gm_pkt_recv(now++, 1, seq0 + i, 10 + (i % 3 != 0), 500, 1);
  expect(gm_fair_check(now) == 0, "two to one service at quanta 1000 and 2000");
  gm_init(QUEUES, CELLS);
  create(10, 1, 2, 1000, 0, 1);
  create(12, 1, 2, 1000, 0, 2);
  seq0 = next_seq;
  for (i = 0; i < 200; i++)
    packet(i < 100 ? 10 : 12, 0, 0, 500, 0, 0);
  gm_fair_begin(now);
  gm_fair_add(10);
  gm_fair_add(12);
  for (i = 0; i < 60; i++)
    gm_pkt_recv(now++, 1, seq0 + i, 10, 500, 1);
  for (i = 0; i < 20; i++)
    gm_pkt_recv(now++, 1, seq0 + 100 + i, 12, 500, 1);
  expect(gm_fair_check(now) == 1, "three to one service at equal quanta");

  /* Fairness of weighted classes, quanta 1000 and 3000 */
  gm_init(QUEUES, CELLS);
  write_reg(0x200 + 32 * 1 + 4 * 0, 1000);
  write_reg(0x200 + 32 * 1 + 4 * 1, 3000);
  create(20, 1, 0, 500, 0, 1);
  create(21, 1, 1, 500, 0, 2);
  create(22, 1, 1, 500, 0, 3);
  seq0 = next_seq;
  for (i = 0; i < 400; i++)
    packet((i % 4 == 0 ? 20 : 21 + i % 2), 0, 0, 500, 0, 0);
  gm_fair_begin(now);
  gm_fair_add_class(1, 0);
  gm_fair_add_class(1, 1);
  for (i = 0; i < 320; i++)
    gm_pkt_recv(now++, 1, seq0 + i, (i % 4 == 0 ? 20 : 21 + i % 2), 500, 1);
  expect(gm_fair_check(now) == 0, "weighted classes share one to three");
  write_reg(0x200 + 32 * 1 + 4 * 1, 3000 | 0x10000);
  gm_fair_begin(now);
  gm_fair_add_class(1, 0);
  gm_fair_add_class(1, 1);
  errors = gm_errors();
  expect(gm_fair_check(now) == 1 && gm_errors() == errors + 1, "a strict class has no share");
  write_reg(0x200 + 32 * 1 + 4 * 1, 3000);
  for (i = 320; i < 400; i++)
    gm_pkt_recv(now++, 1, seq0 + i, (i % 4 == 0 ? 20 : 21 + i % 2), 500, 1);
  gm_fair_begin(now);
  gm_fair_add_class(1, 0);
  gm_fair_add_class(1, 1);
  errors = gm_errors();
  expect(gm_fair_check(now) == 1 && gm_errors() == errors + 1, "an empty class has no share");

  feature_selftest();
  mcast_selftest();
  pairing_selftest();

  gm_report();
  printf("gm self-test: %d passed, %d failed\n", passed, failed);
  return failed + gm_selftest_shaping();
}

/* WRED ramp, random number and IPv4 checksum, worked by hand */

static long long ecn_packet(int qid, int prio, int length, int ecn, int code)
{
  int cells = (length + 127) / 128;

  gm_pkt_sent(now++, next_seq++, tuser(qid, 0, prio, length) | (long long)ecn << 34, 0);
  return gm_adm(now++, adm_record(qid, 0, prio, cells, code, 0) | (long long)ecn << 8);
}

static void set_seed(unsigned seed)
{
  write_reg(0x680, (int)seed);
  now += 3;
}

static void feature_selftest(void)
{
  static const unsigned char header[20] = {0x45, 0x00, 0x00, 0x73, 0x00, 0x00, 0x40,
                                           0x00, 0x40, 0x11, 0xB8, 0x61, 0xC0, 0xA8,
                                           0x00, 0x01, 0xC0, 0xA8, 0x00, 0xC7};
  unsigned char marked[20];
  unsigned state = 1;
  int errors, i;

  /* x^32 + x^22 + x^2 + x + 1 in Galois form: the first four steps from 1 are
     0x80200003, 0xC0300002, 0x60180001 and 0xB02C0003 */
  expect(gm_lfsr_advance(1) == 0x8A0F3DB5u, "32 steps from 1");
  expect(gm_lfsr_advance(0x8A0F3DB5u) == 0x90BD2FA6u, "64 steps from 1");

  /* Ramp from 100 to 1,100 cells ending at 10 %: SLOPE 105, so 600 cells give 52,500 */
  expect(gm_wred_ramp(100, 1100, 105, 1, 0, 600, 0, 52499) == 9, "ramp drops below the product");
  expect(gm_wred_ramp(100, 1100, 105, 1, 0, 600, 0, 52500) == 0, "ramp admits at the product");
  expect(gm_wred_ramp(100, 1100, 105, 1, 0, 600, 1, 0) == 1, "ramp marks ECN capable");
  expect(gm_wred_ramp(100, 1100, 105, 1, 0, 100, 0, 0) == 0, "no drop at MIN");
  expect(gm_wred_ramp(100, 1100, 105, 1, 0, 101, 0, 104) == 9, "one cell above MIN");
  expect(gm_wred_ramp(100, 1100, 105, 1, 0, 1100, 1, 0) == 10, "above MAX without MARK_MAX");
  expect(gm_wred_ramp(100, 1100, 105, 1, 1, 1100, 1, 0) == 1, "above MAX with MARK_MAX");
  expect(gm_wred_ramp(100, 1100, 105, 1, 1, 1100, 0, 0) == 10, "above MAX not ECN capable");
  expect(gm_wred_ramp(100, 1100, 105, 0, 1, 5000, 0, 0) == 0, "disabled profile");
  expect(gm_wred_ramp(500, 500, 65535, 1, 0, 499, 0, 0) == 0, "no ramp below MAX");
  expect(gm_wred_ramp(500, 500, 65535, 1, 0, 500, 0, 0xFFFFF) == 10, "no ramp at MAX");
  expect(gm_wred_ramp(0, 32767, 65535, 1, 0, 32766, 0, 0xFFFFF) == 9, "widest product");

  /* The classic header, checksum 0xB861: CE adds 3 to the type-of-service word */
  expect(gm_ipv4_checksum(header, 20) == 0xB861, "full checksum");
  expect(gm_ipv4_mark_checksum(0xB861, 0) == 0xB85E, "mark from not ECT");
  expect(gm_ipv4_mark_checksum(0xB85F, 2) == 0xB85E, "mark from ECT(0)");
  expect(gm_ipv4_mark_checksum(0xB860, 1) == 0xB85E, "mark from ECT(1)");
  expect(gm_ipv4_mark_checksum(0x0002, 0) == 0xFFFE, "end-around carry");
  for (i = 0; i < 20; i++)
    marked[i] = header[i];
  for (i = 0; i < 4; i++) {
    marked[1] = (unsigned char)i;
    marked[10] = (unsigned char)(gm_ipv4_checksum(marked, 20) >> 8);
    marked[11] = (unsigned char)gm_ipv4_checksum(marked, 20);
    expect(gm_ipv4_mark_checksum(marked[10] << 8 | marked[11], i) ==
               (i == 3 ? (marked[10] << 8 | marked[11]) : 0xB85E),
           "incremental equals full");
  }

  /* Replay: queue 30 on profile 1, ramp 0 to 4 cells with MARK_MAX */
  gm_init(QUEUES, CELLS);
  gm_features(1, 0, 0);
  create(30, 0, 0, 1000, 1, 1);
  write_reg(0x610, 0);
  write_reg(0x614, 4);
  write_reg(0x618, 0);
  write_reg(0x61C, 3);
  now += 3;
  expect(ecn_packet(30, 0, 300, 0, 0), "empty queue admitted");
  expect(ecn_packet(30, 0, 300, 0, 0), "below MAX admitted");
  expect(ecn_packet(30, 0, 300, 0, 10), "at MAX dropped");
  expect(ecn_packet(30, 0, 300, 1, 1), "at MAX marked");
  for (i = 0; i < 4; i++)
    state = gm_lfsr_advance(state);
  expect((unsigned)gm_wred_lfsr() == state, "one advance per lossy decision");
  write_reg(0x420, 0x100);
  now += 3;
  expect(ecn_packet(31, 1, 300, 0, 2), "lossless to a disabled queue");
  expect((unsigned)gm_wred_lfsr() == state, "lossless decision keeps the register");
  expect(ecn_packet(31, 0, 300, 0, 2), "lossy to a disabled queue");
  state = gm_lfsr_advance(state);
  expect((unsigned)gm_wred_lfsr() == state, "a disabled verdict is an evaluation");

  /* Seed 0x400 gives R = 1,024 against 9 and then 12 cells */
  errors = gm_errors();
  now += 2;
  expect(gm_apb_write(now, 0x680, 0, 0xF, 1) == 1, "a zero seed is refused");
  expect(gm_apb_write(now, 0x684, 5, 0xF, 1) == 1, "no register at 0x684");
  expect(gm_errors() == errors, "refusals are expected");
  write_reg(0x614, 1000);
  write_reg(0x618, 113);
  set_seed(0x400);
  expect(ecn_packet(30, 0, 300, 0, 0), "9 x 113 is not above 1,024");
  write_reg(0x618, 86);
  set_seed(0x400);
  expect(ecn_packet(30, 0, 300, 0, 9), "12 x 86 is above 1,024");
  set_seed(0x400);
  expect(ecn_packet(30, 0, 300, 1, 1), "ECN capable is marked");
  /* Then R = 0xB6F6DAD8 & 0xFFFFF = 449,240, far above 15 x 86 */
  expect(ecn_packet(30, 0, 300, 0, 0), "the seed moved on");
}

/* Two copies of a multicast packet that can leave by one port after a move */

enum { EGRESS_LAG = 2 };

/* Multicast queues of ports 1 to 3, entered in the port map */
static const int mcast_queues[16] = {0, 100, 101, 102};

static int mcast_packet(int group, unsigned members, int iport, int length)
{
  int cells = (length + 127) / 128, port, first = 1, matched = 1;

  gm_pkt_sent(now++, next_seq++, tuser(group, iport, 0, length) | 1, 0);
  for (port = 0; port < 16; port++) {
    if (!(members >> port & 1))
      continue;
    matched &= gm_adm(now++, ((long long)mcast_queues[port] << 23) | ((long long)iport << 19) |
                                 ((long long)cells << 9) | 1LL << 7 | (long long)first << 6 |
                                 (long long)(members >> (port + 1) == 0) << 5);
    first = 0;
  }
  return matched;
}

/* Last beat, then the egress release of the copy after the egress lag */
static void copy_leaves(int port, int seq, int group, int length, int qid, int iport)
{
  gm_pkt_recv(now, port, seq, group, length, 1);
  now += EGRESS_LAG;
  gm_rel(now++, rel_record(qid, iport, 0, (length + 127) / 128, 0) & ~1);
}

static void command(int opcode, int arg0, int tag)
{
  write_reg(0x80, arg0);
  write_reg(0x90, opcode | tag << 8);
  now += 5;
  gm_cmd_cpl(now++, (int)(0x80000000u | (unsigned)(tag << 16) | (unsigned)opcode << 8));
}

/* A fresh model with multicast and commands, ports 1 to last enabled and
   their multicast queues created and mapped */
static void mcast_ports(int last)
{
  int port;

  gm_init(QUEUES, CELLS);
  gm_features(0, 1, 0);
  gm_cmds_build(1);
  for (port = 1; port <= last; port++) {
    write_reg(0x100 + 4 * port, 1);
    create(mcast_queues[port], port, 0, 1000, 0, port);
    write_reg(0x800 + 32 * port, mcast_queues[port] | 1 << 15);
  }
}

static void mcast_selftest(void)
{
  int errors, first, moved, alike, late;

  mcast_ports(3);
  write_reg(0xA00, 1);
  write_reg(0xA04, 0x6);
  write_reg(0xA00, 2);
  write_reg(0xA04, 0xC);
  now += 3;
  errors = gm_errors();

  /* Group 1 on ports 1 and 2 */
  first = next_seq;
  expect(mcast_packet(1, 0x6, 0, 100), "copies of the first packet admitted");
  copy_leaves(1, first, 1, 100, 100, 0);
  copy_leaves(2, first, 1, 100, 101, 0);
  gm_rel(now++, rel_record(101, 0, 0, 1, 0) & ~2);
  expect(gm_errors() == errors, "first packet left by both ports");

  /* Queue 100 moves to port 2 with a copy of the next packet in it, so both
     copies can leave by port 2. An alike packet to group 2 puts a copy in
     queue 101 behind it, and the flush of 101 discards that one, while the
     model takes the discard for the older copy, already dequeued. */
  moved = next_seq;
  expect(mcast_packet(1, 0x6, 5, 300), "copies of the moved packet admitted");
  command(5, 100 | 2 << 16, 4);
  alike = next_seq;
  expect(mcast_packet(2, 0xC, 5, 300), "copies of the alike packet admitted");
  write_reg(0x80, 101);
  write_reg(0x90, 4 | 5 << 8);
  now += 5;
  gm_rel(now++, rel_record(101, 5, 0, 3, 0) & ~1);
  gm_cmd_cpl(now++, (int)(0x80000000u | 5u << 16 | 4u << 8));
  expect(gm_errors() == errors, "flush of queue 101");

  /* The egress release names queue 101, so the copy that left by port 2 is
     that of 101, and the copy of 100 leaves by port 1 later */
  copy_leaves(2, moved, 1, 300, 101, 5);
  copy_leaves(1, moved, 1, 300, 100, 5);
  gm_rel(now++, rel_record(100, 5, 0, 3, 0) & ~2);
  copy_leaves(3, alike, 2, 300, 102, 5);
  gm_rel(now++, rel_record(102, 5, 0, 3, 0) & ~2);
  expect(gm_errors() == errors, "departures and releases of copies taken apart by the release");
  expect(gm_final(now) == 0 && gm_check_idle(now, CELLS) == 0, "every copy accounted at idle");
  expect(gm_mcast_copies(2) == 5 && gm_mcast_copies(3) == 1, "five copies left and one flushed");
  expect(gm_outstanding() == 0, "no multicast packet outstanding");

  /* Egress release one cycle late */
  late = next_seq;
  expect(mcast_packet(2, 0xC, 6, 100), "copies of the late packet admitted");
  copy_leaves(2, late, 2, 100, 101, 6);
  errors = gm_errors();
  gm_pkt_recv(now, 3, late, 2, 100, 1);
  now += EGRESS_LAG + 1;
  gm_rel(now++, rel_record(102, 6, 0, 1, 0) & ~1);
  expect(gm_errors() == errors + 2, "a queue release one cycle late is missed and matches no copy");
}

/* Discards taken for packets that wait at the egress */

static void flush_push(int qid, int tag)
{
  write_reg(0x80, qid);
  write_reg(0x90, 4 | tag << 8);
  now += 2;
}

static void flush_read(int tag)
{
  now += 2;
  gm_cmd_cpl(now++, (int)(0x80000000u | (unsigned)(tag << 16) | 4u << 8));
}

static void unicast_leaves(int port, int seq, int qid, int iport, int length)
{
  gm_pkt_recv(now, port, seq, qid, length, 1);
  now += EGRESS_LAG;
  gm_rel(now++, rel_record(qid, iport, 0, (length + 127) / 128, 0));
}

static void pairing_selftest(void)
{
  int errors, seq0, handed, i;

  /* Two packets wait at the egress while a flush discards three and, after
     its completion was read, a second flush the two sent since. The first
     flush's discards may only take the first five packets, so when the two
     waiting ones leave, their discards move on through the second flush's. */
  gm_init(QUEUES, CELLS);
  gm_cmds_build(1);
  create(7, 2, 0, 1000, 0, 1);
  seq0 = next_seq;
  for (i = 0; i < 5; i++)
    packet(7, 1, 0, 100, 0, 0);
  errors = gm_errors();
  flush_push(7, 2);
  for (i = 0; i < 3; i++)
    gm_rel(now++, rel_record(7, 1, 0, 1, 0));
  flush_read(2);
  packet(7, 1, 0, 100, 0, 0);
  packet(7, 1, 0, 100, 0, 0);
  flush_push(7, 3);
  gm_rel(now++, rel_record(7, 1, 0, 1, 0));
  gm_rel(now++, rel_record(7, 1, 0, 1, 0));
  flush_read(3);
  unicast_leaves(2, seq0, 7, 1, 100);
  unicast_leaves(2, seq0 + 1, 7, 1, 100);
  expect(gm_errors() == errors && gm_final(now) == 0 && gm_check_idle(now, CELLS) == 0,
         "discards of two flushes move to the packets each flush can have discarded");
  expect(gm_discards_handed(0) == 2, "two discards handed on");

  /* The packet taken as discarded keeps its place, so a younger one that
     leaves before it is reported, and its own departure is still checked */
  gm_init(QUEUES, CELLS);
  gm_cmds_build(1);
  create(7, 2, 0, 1000, 0, 1);
  seq0 = next_seq;
  for (i = 0; i < 3; i++)
    packet(7, 1, 0, 100, 0, 0);
  flush_push(7, 2);
  gm_rel(now++, rel_record(7, 1, 0, 1, 0));
  flush_read(2);
  errors = gm_errors();
  unicast_leaves(2, seq0 + 1, 7, 1, 100);
  expect(gm_errors() == errors + 1, "a packet leaving before an older one taken as discarded");
  unicast_leaves(2, seq0, 7, 1, 100);
  expect(gm_errors() == errors + 1 && gm_final(now) == 0, "the older one leaves, its discard moves on");

  /* A discard release after the flush's completion was read */
  gm_init(QUEUES, CELLS);
  gm_cmds_build(1);
  create(7, 2, 0, 1000, 0, 1);
  packet(7, 1, 0, 100, 0, 0);
  flush_push(7, 2);
  flush_read(2);
  errors = gm_errors();
  gm_rel(now++, rel_record(7, 1, 0, 1, 0));
  expect(gm_errors() == errors + 1, "a discard release after the flush completed");

  /* Three alike multicast packets to ports 1 and 2. The flush of queue 101
     discards the third one's copy, and the model takes the release for the
     first one's. The second one's copy then leaves before the first one's. */
  mcast_ports(2);
  write_reg(0xA00, 1);
  write_reg(0xA04, 0x6);
  now += 3;
  seq0 = next_seq;
  for (i = 0; i < 3; i++)
    expect(mcast_packet(1, 0x6, 0, 100), "copies of the alike packets admitted");
  flush_push(101, 3);
  gm_rel(now++, rel_record(101, 0, 0, 1, 0) & ~1);
  flush_read(3);
  errors = gm_errors();
  handed = gm_discards_handed(1);
  copy_leaves(2, seq0 + 1, 1, 100, 101, 0);
  expect(gm_errors() == errors + 1, "a copy leaving before an older one taken as discarded");
  copy_leaves(2, seq0, 1, 100, 101, 0);
  expect(gm_errors() == errors + 2 && gm_discards_handed(1) == handed + 1,
         "the older copy leaves after the younger one, and its discard moves to the third packet's");
}
