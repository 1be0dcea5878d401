/* Reference model of admission, queue order and packet fate */
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gtm_model.h"
#include "gtm_model_core.h"

struct packet;
static void recv_after_commands(long long cycle, struct packet *packet, int port);
static void note_flushed(long long cycle, int index);

enum {
  NUM_PORTS = 16,
  NUM_PRIOS = 8,
  NUM_CLASSES = 8,
  NUM_POOLS = 4,
  NUM_PROFILES = 8,
  MAX_QUEUES = 4096,
  MTU_BYTES = 9216,
  CELL_BYTES = 128,
  CMD_DEPTH = 16,
  CMD_RING = 64,
  WRITE_RING = 64,
  SETTING_DELAY = 3,
  PRINT_LIMIT = 40,
  LIST_LIMIT = 5,
  EGRESS_RELEASE_LAG = 2,
  DEPARTURE_RING = 8,
  PLACE_DEPTH = 8
};

enum {
  ADM_ADMIT,
  ADM_MARK,
  ADM_DROP_DISABLED,
  ADM_DROP_BUFFER,
  ADM_DROP_POOL,
  ADM_DROP_QUEUE,
  ADM_DROP_PG,
  ADM_DROP_DESC,
  ADM_DROP_HEADROOM,
  ADM_DROP_WRED,
  ADM_DROP_WRED_MAX,
  NUM_CODES = 16
};

enum { OP_NOP, OP_CREATE, OP_MODIFY, OP_DELETE, OP_FLUSH, OP_MOVE, OP_SET_SHAPER };

enum {
  CPL_OK,
  CPL_BAD_OPCODE,
  CPL_UNSUPPORTED,
  CPL_BAD_QUEUE,
  CPL_BAD_PORT,
  CPL_BAD_CLASS,
  CPL_BAD_QUANTUM,
  CPL_BAD_PROFILE,
  CPL_QUEUE_LIVE,
  CPL_QUEUE_NOT_LIVE
};

enum packet_state { PKT_WAIT_REQUEST, PKT_NO_REQUEST, PKT_DROPPED, PKT_ADMITTED, PKT_MISSED, PKT_LOST };

struct packet {
  int seq;
  int qid;
  int iport;
  int prio;
  int length;
  int cells;
  int ecn;
  int framing_error;
  long long sent_cycle;
  enum packet_state state;
  int headroom;
  int released;
  int received;
  int next_in_queue;
  int next_unreleased;
  int flushed;
  int skipped;
  int overtaken_ports;
  int release_missed;
  long long discard_cycle;
  int visit;
};

struct flow {
  long long bytes;
  long long window_bytes;
  int max_length;
  int backlog;
  int member;
  int gaps;
};

struct queue {
  int live;
  int port;
  int cls;
  int quantum;
  int profile;
  int will_be_live;
  int create_pending;
  long long create_read_cycle;
  int live_seen;
  int modify_pending;
  int new_profile;
  int cells;
  int head;
  int tail;
  int unreleased;
  struct flow flow;
};

struct command {
  int opcode;
  int tag;
  int qid;
  int port;
  int cls;
  int quantum;
  int profile;
  int status;
};

struct setting_write {
  long long cycle;
  int addr;
  int data;
};

struct config {
  int pool[NUM_PRIOS];
  int lossless[NUM_PRIOS];
  int pg_limit[NUM_PRIOS];
  int xoff[NUM_PRIOS];
  int xon[NUM_PRIOS];
  int headroom[NUM_PRIOS];
  int pool_size[NUM_POOLS];
  int alpha[NUM_PROFILES];
};

struct model {
  int num_queues;
  int num_cells;
  struct config cfg;
  struct setting_write writes[WRITE_RING];
  int write_head;
  int write_count;
  unsigned arg0;
  unsigned arg1;
  struct command commands[CMD_RING];
  int command_head;
  int command_count;

  struct queue queues[MAX_QUEUES];
  struct flow classes[NUM_PORTS][NUM_CLASSES];
  int class_quantum[NUM_PORTS][NUM_CLASSES];
  int class_strict[NUM_PORTS][NUM_CLASSES];
  int shared[NUM_PORTS][NUM_PRIOS];
  int headroom[NUM_PORTS][NUM_PRIOS];
  int pool[NUM_POOLS];
  int total;
  int descriptors;

  struct packet *packets;
  int packet_count;
  int packet_capacity;
  int *seq_index;
  int seq_capacity;
  int next_request;
  int open_packets;
  int expected;

  int sent;
  int admitted;
  int dropped[NUM_CODES];
  int malformed;
  int drop_count;
  int received;
  int flushed;
  int lost;
  int mismatches;
  int errors;
  int window_open;
  long long window_cycle;

  /* Unicast departures whose egress release is still to come */
  long long departure_cycle[DEPARTURE_RING];
  int departure_index[DEPARTURE_RING];
  int departures;
  int egress_releases;
  int discards_handed;
  int visit;
};

static struct model gm;

static const char *code_name(int code)
{
  static const char *names[] = {"admit", "admit and mark", "disabled queue", "buffer full",
                                "pool", "queue threshold", "port and priority limit",
                                "descriptors", "headroom overflow", "WRED", "above WRED maximum"};
  return code <= ADM_DROP_WRED_MAX ? names[code] : "undefined code";
}

static void error(long long cycle, const char *format, ...)
{
  va_list args;

  gm.errors++;
  if (gm.errors <= PRINT_LIMIT) {
    printf("gm error at cycle %lld: ", cycle);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    printf("\n");
  } else if (gm.errors == PRINT_LIMIT + 1) {
    printf("gm: further errors are counted and not printed\n");
  }
  fflush(stdout);
}

static long long field(long long value, int low, int width)
{
  return (value >> low) & ((1LL << width) - 1);
}

/* Configuration */

static void reset_config(void)
{
  int i;

  memset(&gm.cfg, 0, sizeof gm.cfg);
  for (i = 0; i < NUM_PRIOS; i++) {
    gm.cfg.pg_limit[i] = gm.num_cells;
    gm.cfg.xoff[i] = gm.num_cells;
    gm.cfg.xon[i] = gm.num_cells;
  }
  gm.cfg.pool_size[0] = gm.num_cells;
  for (i = 0; i < NUM_PROFILES; i++)
    gm.cfg.alpha[i] = 9;
}

static int is_setting(int addr)
{
  if (addr >= 0x400 && addr < 0x500)
    return (addr & 0x1F) <= 0x10;
  return (addr >= 0x500 && addr < 0x510) || (addr >= 0x580 && addr < 0x5A0);
}

static void apply_setting(long long cycle, int addr, int data)
{
  int cells = data & 0x7FFF;
  int index, port;

  if (addr >= 0x580) {
    gm.cfg.alpha[(addr - 0x580) / 4] = data & 0xF;
    return;
  }
  if (addr >= 0x500) {
    gm.cfg.pool_size[(addr - 0x500) / 4] = cells;
    return;
  }
  index = (addr - 0x400) / 32;
  switch (addr & 0x1F) {
    case 0x00:
      if ((data & 3) != gm.cfg.pool[index] || ((data >> 8) & 1) != gm.cfg.lossless[index])
        for (port = 0; port < NUM_PORTS; port++)
          if (gm.shared[port][index] != 0 || gm.headroom[port][index] != 0) {
            error(cycle, "pool or lossless flag of priority %d changed while it holds cells", index);
            break;
          }
      gm.cfg.pool[index] = data & 3;
      gm.cfg.lossless[index] = (data >> 8) & 1;
      break;
    case 0x04: gm.cfg.pg_limit[index] = cells; break;
    case 0x08: gm.cfg.xoff[index] = cells; break;
    case 0x0C: gm.cfg.xon[index] = cells; break;
    default: gm.cfg.headroom[index] = cells; break;
  }
}

static void apply_due_settings(long long cycle)
{
  gm_feat_settings(cycle);
  while (gm.write_count > 0 && gm.writes[gm.write_head].cycle <= cycle) {
    apply_setting(gm.writes[gm.write_head].cycle, gm.writes[gm.write_head].addr,
                  gm.writes[gm.write_head].data);
    gm.write_head = (gm.write_head + 1) % WRITE_RING;
    gm.write_count--;
  }
}

static int register_known(int addr)
{
  static const int singles[] = {0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x20, 0x24,
                                0x40, 0x44, 0x48, 0x80, 0x84, 0x90, 0x94, 0x98};
  unsigned i;

  for (i = 0; i < sizeof singles / sizeof singles[0]; i++)
    if (addr == singles[i])
      return 1;
  return (addr >= 0x100 && addr < 0x140) || (addr >= 0x200 && addr < 0x400) || is_setting(addr);
}

static int register_reserved(int addr)
{
  return (addr >= 0x0088 && addr <= 0x008F) || (addr >= 0x0140 && addr <= 0x017F) ||
         (addr >= 0x0600 && addr <= 0x06FF) || (addr >= 0x0800 && addr <= 0x09FF) ||
         (addr >= 0x0A00 && addr <= 0x0A3F) || (addr >= 0x0C00 && addr <= 0x0C3F) ||
         (addr >= 0x1000 && addr <= 0x1FFF);
}

static int register_read_only(int addr)
{
  return addr <= 0x10 || addr == 0x94 || addr == 0x98;
}

/* Commands */

static int command_status(const struct command *command)
{
  const struct queue *queue;

  if (command->opcode >= 7)
    return CPL_BAD_OPCODE;
  if (command->opcode == OP_SET_SHAPER)
    return gm_shape_command_status(gm.num_queues, gm.arg0, gm.arg1);
  if (command->opcode >= OP_DELETE && command->opcode <= OP_MOVE && !gm_cmds_built())
    return CPL_UNSUPPORTED;
  if (command->opcode == OP_NOP)
    return CPL_OK;
  if (command->qid >= gm.num_queues)
    return CPL_BAD_QUEUE;
  if ((command->opcode == OP_CREATE || command->opcode == OP_MOVE) && command->port >= NUM_PORTS)
    return CPL_BAD_PORT;
  if ((command->opcode == OP_CREATE || command->opcode == OP_MOVE) && command->cls >= NUM_CLASSES)
    return CPL_BAD_CLASS;
  if (command->opcode <= OP_MODIFY && command->quantum == 0)
    return CPL_BAD_QUANTUM;
  if (command->opcode <= OP_MODIFY && command->profile >= NUM_PROFILES)
    return CPL_BAD_PROFILE;
  queue = &gm.queues[command->qid];
  if (command->opcode == OP_CREATE && queue->will_be_live)
    return CPL_QUEUE_LIVE;
  if (command->opcode != OP_CREATE && !queue->will_be_live)
    return CPL_QUEUE_NOT_LIVE;
  if (command->opcode == OP_MOVE && !gm_cmds_port_enabled(command->port))
    return GMC_PORT_DISABLED;
  return CPL_OK;
}

static void push_command(long long cycle, int data)
{
  struct command *command;
  struct queue *queue;

  if (gm.command_count == CMD_RING) {
    error(cycle, "more than %d commands without a completion read", CMD_RING);
    return;
  }
  command = &gm.commands[(gm.command_head + gm.command_count) % CMD_RING];
  gm.command_count++;
  command->opcode = data & 0xF;
  command->tag = (data >> 8) & 0xFF;
  command->qid = gm.arg0 & 0xFFFF;
  command->port = (gm.arg0 >> 16) & 0xFF;
  command->cls = (gm.arg0 >> 24) & 0xFF;
  command->quantum = gm.arg1 & 0xFFFF;
  command->profile = (gm.arg1 >> 16) & 0xFF;
  command->status = command_status(command);
  if (command->status != CPL_OK || command->opcode == OP_NOP || command->opcode == OP_SET_SHAPER)
    return;

  /* The queue is not live yet, so its settings can be taken now */
  queue = &gm.queues[command->qid];
  gm_cmds_pushed(cycle, command->opcode, command->qid, command->port, command->cls);
  if (command->opcode == OP_DELETE) {
    queue->will_be_live = 0;
  } else if (command->opcode == OP_FLUSH || command->opcode == OP_MOVE) {
  } else if (command->opcode == OP_CREATE) {
    queue->will_be_live = 1;
    queue->create_pending = 1;
    queue->live_seen = 0;
    queue->port = command->port;
    queue->cls = command->cls;
    queue->quantum = command->quantum;
    queue->profile = command->profile;
  } else {
    queue->modify_pending++;
    queue->new_profile = command->profile;
  }
}

/* Admission */

static long long lossless_reserve(void)
{
  long long reserve = 0;
  int pool_lossless[NUM_POOLS] = {0};
  int port, prio, pool;

  for (prio = 0; prio < NUM_PRIOS; prio++)
    if (gm.cfg.lossless[prio])
      pool_lossless[gm.cfg.pool[prio]] = 1;
  for (pool = 0; pool < NUM_POOLS; pool++)
    if (pool_lossless[pool])
      reserve += gm.cfg.pool_size[pool] - gm.pool[pool];
  for (prio = 0; prio < NUM_PRIOS; prio++)
    if (gm.cfg.lossless[prio])
      for (port = 0; port < NUM_PORTS; port++)
        reserve += gm.cfg.headroom[prio] - gm.headroom[port][prio];
  return reserve;
}

/* Returns the verdict as in adm_verdict_t, code in bits 4:1 and headroom in bit 0 */
static int decide(int live, int profile, int qid, int iport, int prio, int cells, int ecn)
{
  int pool = gm.cfg.pool[prio];
  long long room, threshold;
  int code;

  if (!live)
    return ADM_DROP_DISABLED << 1;
  if (gm.total + cells > gm.num_cells)
    return ADM_DROP_BUFFER << 1;

  if (gm.cfg.lossless[prio]) {
    if (gm.descriptors + 1 > gm.num_cells)
      return ADM_DROP_DESC << 1;
    if (gm.shared[iport][prio] + cells <= gm.cfg.xoff[prio] &&
        gm.pool[pool] + cells <= gm.cfg.pool_size[pool])
      return ADM_ADMIT << 1;
    if (gm.headroom[iport][prio] + cells <= gm.cfg.headroom[prio])
      return (ADM_ADMIT << 1) | 1;
    return ADM_DROP_HEADROOM << 1;
  }

  if (gm.pool[pool] + cells > gm.cfg.pool_size[pool])
    return ADM_DROP_POOL << 1;
  room = gm.cfg.pool_size[pool] - gm.pool[pool];
  code = gm.cfg.alpha[profile];
  threshold = code >= 6 ? room << (code - 6) : room >> (6 - code);
  if (gm.queues[qid].cells + cells > threshold)
    return ADM_DROP_QUEUE << 1;
  if (gm.shared[iport][prio] + cells > gm.cfg.pg_limit[prio])
    return ADM_DROP_PG << 1;
  if (gm.num_cells - gm.descriptors <= lossless_reserve())
    return ADM_DROP_DESC << 1;
  return gm_wred_decide(profile, gm.queues[qid].cells, ecn) << 1;
}

static void take_cells(int qid, int iport, int prio, int cells, int headroom)
{
  gm.queues[qid].cells += cells;
  gm.descriptors++;
  gm.total += cells;
  if (headroom) {
    gm.headroom[iport][prio] += cells;
  } else {
    gm.shared[iport][prio] += cells;
    gm.pool[gm.cfg.pool[prio]] += cells;
  }
}

static void give_back(long long cycle, const char *name, int *count, int amount)
{
  if (*count < amount) {
    error(cycle, "release makes %s negative (%d - %d)", name, *count, amount);
    *count = 0;
  } else {
    *count -= amount;
  }
}

/* Packet records */

static int seq_slot(int seq)
{
  unsigned slot = ((unsigned)seq * 2654435761u) & (unsigned)(gm.seq_capacity - 1);

  while (gm.seq_index[slot] >= 0 && gm.packets[gm.seq_index[slot]].seq != seq)
    slot = (slot + 1) & (unsigned)(gm.seq_capacity - 1);
  return (int)slot;
}

static struct packet *find_packet(int seq)
{
  int index = gm.seq_index[seq_slot(seq)];

  return index >= 0 ? &gm.packets[index] : NULL;
}

static void grow_tables(void)
{
  int i;

  if (gm.packet_count == gm.packet_capacity) {
    gm.packet_capacity *= 2;
    gm.packets = (struct packet *)realloc(gm.packets, (size_t)gm.packet_capacity * sizeof *gm.packets);
  }
  if (2 * (gm.packet_count + 1) > gm.seq_capacity) {
    free(gm.seq_index);
    gm.seq_capacity *= 2;
    gm.seq_index = (int *)malloc((size_t)gm.seq_capacity * sizeof *gm.seq_index);
    for (i = 0; i < gm.seq_capacity; i++)
      gm.seq_index[i] = -1;
    for (i = 0; i < gm.packet_count; i++)
      gm.seq_index[seq_slot(gm.packets[i].seq)] = i;
  }
  if (gm.packets == NULL || gm.seq_index == NULL) {
    printf("gm: out of memory\n");
    exit(1);
  }
}

static void unlink_packet(int *head, int index, int in_queue_list)
{
  int *link = head;

  while (*link >= 0) {
    struct packet *packet = &gm.packets[*link];
    int *next = in_queue_list ? &packet->next_in_queue : &packet->next_unreleased;

    if (*link == index) {
      *link = *next;
      return;
    }
    link = next;
  }
}

static void fix_tail(struct queue *queue)
{
  int index = queue->head;

  queue->tail = -1;
  while (index >= 0) {
    queue->tail = index;
    index = gm.packets[index].next_in_queue;
  }
}

static int is_open(const struct packet *packet)
{
  return packet->state == PKT_WAIT_REQUEST ||
         (packet->state == PKT_ADMITTED &&
          (!packet->released || (!packet->received && !packet->framing_error && !packet->flushed)));
}

static struct packet *match_request(long long cycle, int qid, int iport, int prio, int cells,
                                    int ecn)
{
  int index, skipped;

  for (index = gm.next_request; index < gm.packet_count; index++) {
    struct packet *packet = &gm.packets[index];

    if (packet->state != PKT_WAIT_REQUEST)
      continue;
    if (packet->qid == qid && packet->iport == iport && packet->prio == prio &&
        packet->cells == cells && packet->ecn == ecn)
      break;
  }
  if (index == gm.packet_count) {
    for (index = gm.next_request; index < gm.packet_count; index++)
      if (gm.packets[index].state == PKT_WAIT_REQUEST)
        break;
    if (index == gm.packet_count) {
      error(cycle, "admission request (queue %d, port %d, priority %d, %d cells) matches no sent "
            "packet", qid, iport, prio, cells);
      return NULL;
    }
    error(cycle, "admission request (queue %d, port %d, priority %d, %d cells, ecn %d) differs "
          "from the next sent packet seq %d (queue %d, port %d, priority %d, %d cells, ecn %d)",
          qid, iport, prio, cells, ecn, gm.packets[index].seq, gm.packets[index].qid,
          gm.packets[index].iport, gm.packets[index].prio, gm.packets[index].cells,
          gm.packets[index].ecn);
  }

  /* Requests come in arrival order, so any packet passed over got none */
  for (skipped = gm.next_request; skipped < index; skipped++) {
    struct packet *packet = &gm.packets[skipped];

    if (packet->state == PKT_WAIT_REQUEST) {
      error(cycle, "packet seq %d (queue %d) got no admission request before seq %d", packet->seq,
            packet->qid, gm.packets[index].seq);
      gm.open_packets--;
      packet->state = PKT_MISSED;
    }
  }
  gm.next_request = index + 1;
  return &gm.packets[index];
}

/* Interface */

void gm_init(int num_queues, int num_cells)
{
  free(gm.packets);
  free(gm.seq_index);
  memset(&gm, 0, sizeof gm);
  gm.num_queues = num_queues;
  gm.num_cells = num_cells;
  gm.packet_capacity = 1024;
  gm.packets = (struct packet *)malloc((size_t)gm.packet_capacity * sizeof *gm.packets);
  gm.seq_capacity = 4096;
  gm.seq_index = (int *)malloc((size_t)gm.seq_capacity * sizeof *gm.seq_index);
  if (gm.packets == NULL || gm.seq_index == NULL) {
    printf("gm: out of memory\n");
    exit(1);
  }
  memset(gm.seq_index, -1, (size_t)gm.seq_capacity * sizeof *gm.seq_index);
  gm_reset(0);
}

void gm_reset(long long cycle)
{
  int i;

  for (i = 0; i < gm.packet_count; i++) {
    struct packet *packet = &gm.packets[i];

    if (packet->state == PKT_WAIT_REQUEST ||
        (packet->state == PKT_ADMITTED && !packet->received && !packet->framing_error)) {
      packet->state = PKT_LOST;
      gm.lost++;
    }
    packet->released = 1;
  }
  gm.next_request = gm.packet_count;
  gm.open_packets = 0;
  gm.departures = 0;

  reset_config();
  gm.write_head = 0;
  gm.write_count = 0;
  gm.arg0 = 0;
  gm.arg1 = 0;
  gm.command_head = 0;
  gm.command_count = 0;
  memset(gm.queues, 0, sizeof gm.queues);
  for (i = 0; i < MAX_QUEUES; i++) {
    gm.queues[i].head = -1;
    gm.queues[i].tail = -1;
    gm.queues[i].unreleased = -1;
  }
  memset(gm.classes, 0, sizeof gm.classes);
  for (i = 0; i < NUM_PORTS * NUM_CLASSES; i++) {
    gm.class_quantum[i / NUM_CLASSES][i % NUM_CLASSES] = MTU_BYTES;
    gm.class_strict[i / NUM_CLASSES][i % NUM_CLASSES] = 0;
  }
  memset(gm.shared, 0, sizeof gm.shared);
  memset(gm.headroom, 0, sizeof gm.headroom);
  memset(gm.pool, 0, sizeof gm.pool);
  gm.total = 0;
  gm.descriptors = 0;
  gm.window_open = 0;
  gm_feat_reset(cycle);
}

int gm_apb_write(long long cycle, int addr, int data, int strb, int slverr)
{
  int outstanding = gm.command_count;
  int expect_error, may_error;

  apply_due_settings(cycle);
  addr &= 0xFFFF;
  if (register_reserved(addr) && (addr & 3) == 0)
    expect_error = strb != 0xF || gm_pfc_write_refused(addr, data) || gm_shape_write_refused(addr);
  else
    expect_error = (addr & 3) != 0 || !register_known(addr) || strb != 0xF ||
                   register_read_only(addr) ||
                   (addr >= 0x580 && addr < 0x5A0 && (data & 0xF) > 9);

  expect_error = gm_feat_write_error(addr, data, strb, expect_error);

  /* Pending commands plus unread completions; only the first part is refused at 16 */
  may_error = expect_error;
  if (!expect_error && addr == 0x90) {
    expect_error = outstanding >= 2 * CMD_DEPTH;
    may_error = outstanding >= CMD_DEPTH;
  }
  if (slverr != expect_error && !(slverr && may_error)) {
    error(cycle, "APB write of 0x%08x to 0x%04x with strobes 0x%x: pslverr %d, expected %d",
          (unsigned)data, addr, strb, slverr, expect_error);
    return 0;
  }
  if (slverr)
    return 1;

  gm_feat_write(cycle, addr, data);
  gm_pfc_apb_write(cycle, addr, data);
  gm_shape_apb_write(addr, data);
  if (is_setting(addr)) {
    struct setting_write *write;

    if (gm.write_count == WRITE_RING) {
      error(cycle, "too many setting writes in flight");
      return 1;
    }
    write = &gm.writes[(gm.write_head + gm.write_count) % WRITE_RING];
    write->cycle = cycle + SETTING_DELAY;
    write->addr = addr;
    write->data = data;
    gm.write_count++;
  } else if (addr >= 0x200 && addr < 0x400) {
    gm.class_quantum[(addr - 0x200) / 32][(addr & 0x1F) / 4] = data & 0xFFFF;
    gm.class_strict[(addr - 0x200) / 32][(addr & 0x1F) / 4] = (data >> 16) & 1;
  } else if (addr == 0x80) {
    gm.arg0 = (unsigned)data;
  } else if (addr == 0x84) {
    gm.arg1 = (unsigned)data;
  } else if (addr == 0x90) {
    push_command(cycle, data);
  }
  return 1;
}

int gm_cmd_cpl(long long cycle, int cpl)
{
  struct command *command;
  struct queue *queue;
  int status = cpl & 0xF;
  int opcode = (cpl >> 8) & 0xF;
  int tag = (cpl >> 16) & 0xFF;

  if (!((unsigned)cpl & 0x80000000u)) {
    error(cycle, "completion read without VALID passed to the model");
    return 1;
  }
  if (gm.command_count == 0) {
    error(cycle, "completion (opcode %d, tag %d, status %d) for no pushed command", opcode, tag,
          status);
    return 1;
  }
  command = &gm.commands[gm.command_head];
  gm.command_head = (gm.command_head + 1) % CMD_RING;
  gm.command_count--;

  if (opcode != command->opcode || tag != command->tag || status != command->status) {
    error(cycle, "completion opcode %d tag %d status %d, expected opcode %d tag %d status %d",
          opcode, tag, status, command->opcode, command->tag, command->status);
    if (opcode != command->opcode || tag != command->tag)
      return 1;
  }
  if (command->status == CPL_OK && status != CPL_OK)
    gm_cmds_cancel(command->opcode, command->qid);
  if (command->status != CPL_OK || status != CPL_OK || command->qid >= gm.num_queues)
    return status != command->status;

  queue = &gm.queues[command->qid];
  if (command->opcode == OP_CREATE) {
    queue->live = 1;
    queue->create_pending = 0;
    queue->create_read_cycle = cycle;
  } else if (command->opcode == OP_MODIFY) {
    queue->quantum = command->quantum;
    queue->profile = command->profile;
    queue->modify_pending--;
  } else if (command->opcode == OP_DELETE) {
    queue->live = 0;
    queue->live_seen = 0;
  } else if (command->opcode == OP_MOVE) {
    queue->port = command->port;
    queue->cls = command->cls;
  }
  gm_cmds_completed(cycle, command->opcode, command->qid);
  return status != command->status;
}

int gm_adm(long long cycle, long long adm)
{
  int verdict = (int)field(adm, 0, 5);
  int copy_last = (int)field(adm, 5, 1);
  int copy_first = (int)field(adm, 6, 1);
  int mcast = (int)field(adm, 7, 1);
  int ecn = (int)field(adm, 8, 1);
  int cells = (int)field(adm, 9, 7);
  int prio = (int)field(adm, 16, 3);
  int iport = (int)field(adm, 19, 4);
  int qid = (int)field(adm, 23, 12);
  struct queue *queue = &gm.queues[qid];
  struct packet *packet;
  int live_choices[2], profile_choices[2], live_count = 1, profile_count = 1;
  int free_create, chosen_live, chosen_profile, candidate, i, j, code, index;

  apply_due_settings(cycle);
  if (mcast)
    return gm_mcast_adm(cycle, adm);
  if (!copy_first || !copy_last)
    error(cycle, "unicast request for queue %d has mcast %d, copy_first %d, copy_last %d", qid,
          mcast, copy_first, copy_last);
  if (cells < 1 || cells > MTU_BYTES / CELL_BYTES) {
    error(cycle, "request for queue %d has %d cells", qid, cells);
    cells = cells < 1 ? 1 : MTU_BYTES / CELL_BYTES;
  }
  packet = match_request(cycle, qid, iport, prio, cells, ecn);
  if (packet != NULL)
    gm_mcast_unicast_decided(cycle, (int)(packet - gm.packets));

  /* Outcome is free while a create is in flight, and stays so for packets
     sent before software read its completion until the queue is seen live */
  free_create = !queue->live_seen &&
                (queue->create_pending ||
                 (queue->live && packet != NULL && packet->sent_cycle <= queue->create_read_cycle));
  live_choices[0] = qid < gm.num_queues && (queue->live || queue->live_seen) && !gm_cmds_dead(qid);
  if (free_create || gm_cmds_delete_free(qid))
    live_choices[live_count++] = !live_choices[0];
  profile_choices[0] = queue->profile;
  if (queue->modify_pending && queue->new_profile != queue->profile)
    profile_choices[profile_count++] = queue->new_profile;

  gm.expected = decide(live_choices[0], profile_choices[0], qid, iport, prio, cells, ecn);
  chosen_live = live_choices[0];
  chosen_profile = profile_choices[0];
  for (i = 0; i < live_count && verdict != gm.expected; i++)
    for (j = 0; j < profile_count && verdict != gm.expected; j++) {
      candidate = decide(live_choices[i], profile_choices[j], qid, iport, prio, cells, ecn);
      if (candidate == verdict) {
        chosen_live = live_choices[i];
        chosen_profile = profile_choices[j];
        gm.expected = candidate;
      }
    }

  if (verdict == gm.expected) {
    if (!chosen_live && gm_cmds_delete_free(qid))
      gm_cmds_dead_seen(qid);
    if (chosen_live && (verdict >> 1) != ADM_DROP_DISABLED) {
      if (gm_cmds_dead(qid))
        gm_cmds_live_after_dead(qid);
      queue->live_seen = 1;
    }
    queue->profile = chosen_profile;
  } else {
    gm.mismatches++;
    error(cycle, "verdict for seq %d (queue %d, port %d, priority %d, %d cells): %s headroom %d, "
          "expected %s headroom %d",
          packet ? packet->seq : -1, qid, iport, prio, cells, code_name(verdict >> 1), verdict & 1,
          code_name(gm.expected >> 1), gm.expected & 1);
  }

  /* Counts follow the model's verdict, packet fate follows the block's */
  code = gm.expected >> 1;
  if (!gm.cfg.lossless[prio])
    gm_wred_evaluated();
  gm_stats_verdict(cycle, qid, verdict >> 1);
  if (packet != NULL)
    gm_wred_fate(packet->seq, verdict >> 1 == ADM_MARK);
  if (code == ADM_ADMIT || code == ADM_MARK)
    take_cells(qid, iport, prio, cells, gm.expected & 1);

  code = verdict >> 1;
  if (code != ADM_ADMIT && code != ADM_MARK) {
    gm.dropped[code]++;
    gm.drop_count++;
    if (packet != NULL) {
      gm.open_packets -= is_open(packet);
      packet->state = PKT_DROPPED;
    }
    return verdict == gm.expected;
  }
  gm.admitted++;
  if (packet == NULL)
    return verdict == gm.expected;
  index = (int)(packet - gm.packets);
  gm.open_packets -= is_open(packet);
  packet->state = PKT_ADMITTED;
  gm.open_packets += is_open(packet);
  if (packet->framing_error)
    gm.drop_count++;
  packet->headroom = verdict & 1;
  packet->next_unreleased = queue->unreleased;
  queue->unreleased = index;
  packet->next_in_queue = -1;
  if (!packet->framing_error) {
    struct flow *class_flow = &gm.classes[queue->port & 0xF][queue->cls & 7];

    queue->flow.backlog++;
    class_flow->backlog++;
    if (packet->length > queue->flow.max_length)
      queue->flow.max_length = packet->length;
    if (packet->length > class_flow->max_length)
      class_flow->max_length = packet->length;
    if (queue->tail >= 0)
      gm.packets[queue->tail].next_in_queue = index;
    else
      queue->head = index;
    queue->tail = index;
  }
  return verdict == gm.expected;
}

static int alike(const struct packet *packet, int iport, int prio, int cells, int headroom)
{
  return packet->iport == iport && packet->prio == prio && packet->cells == cells &&
         packet->headroom == headroom;
}

/* The unicast packet whose egress release is due in the cycle, taken off
   the list when take is set, or -1. A departure whose release did not come
   exactly EGRESS_RELEASE_LAG cycles after its last beat is reported, and a
   later release may still take it. */
static int departure_due(long long cycle, int take)
{
  int due = -1, kept = 0, i;

  for (i = 0; i < gm.departures; i++) {
    long long left = gm.departure_cycle[i];
    int index = gm.departure_index[i];

    if (left + EGRESS_RELEASE_LAG == cycle && take) {
      due = index;
      continue;
    }
    if (left + EGRESS_RELEASE_LAG < cycle) {
      gm.packets[index].release_missed = 1;
      error(cycle, "seq %d (queue %d) left in cycle %lld and had no release %d cycles later",
            gm.packets[index].seq, gm.packets[index].qid, left, EGRESS_RELEASE_LAG);
      continue;
    }
    gm.departure_cycle[kept] = left;
    gm.departure_index[kept++] = index;
  }
  gm.departures = kept;
  return due;
}

static void note_departure(long long cycle, int index)
{
  departure_due(cycle, 0);
  if (gm.departures > 0 && gm.departure_cycle[gm.departures - 1] == cycle) {
    error(cycle, "seq %d ended in the cycle of the last beat of seq %d", gm.packets[index].seq,
          gm.packets[gm.departure_index[gm.departures - 1]].seq);
    gm.packets[index].release_missed = 1;
    return;
  }
  if (gm.departures == DEPARTURE_RING) {
    error(cycle, "more than %d departures wait for their release", DEPARTURE_RING);
    gm.packets[index].release_missed = 1;
    return;
  }
  gm.departure_cycle[gm.departures] = cycle;
  gm.departure_index[gm.departures++] = index;
}

/* A release in the cycle can be the discard of a malformed packet, or of a
   packet that a flush or delete of its queue running then can have had ahead.
   A packet whose egress release did not come may take a later one. */
static int may_discard(const struct packet *packet, long long cycle)
{
  return packet->framing_error || packet->release_missed ||
         gm_cmds_discardable(packet->qid, packet->sent_cycle, cycle);
}

/* The oldest (or with youngest set, the youngest) packet of the queue alike
   in the counts, not left and not released, that the release in the cycle
   can have discarded, or -1. When none may have been discarded then, the
   oldest alike one is given in any_alike. The unreleased list is newest
   first. */
static int discard_candidate(const struct queue *queue, int iport, int prio, int cells,
                             int headroom, long long cycle, int youngest, int *any_alike)
{
  int index, found = -1;

  *any_alike = -1;
  for (index = queue->unreleased; index >= 0; index = gm.packets[index].next_unreleased) {
    const struct packet *packet = &gm.packets[index];

    if ((packet->received && !packet->release_missed) ||
        !alike(packet, iport, prio, cells, headroom))
      continue;
    *any_alike = index;
    if (may_discard(packet, cycle) && (found < 0 || !youngest))
      found = index;
  }
  return found;
}

/* The discard of the release in cycle discard_cycle goes to the packet */
static void take_discard(long long cycle, int index, long long discard_cycle)
{
  struct packet *packet = &gm.packets[index];

  gm.open_packets -= is_open(packet);
  packet->released = 1;
  packet->discard_cycle = discard_cycle;
  unlink_packet(&gm.queues[packet->qid].unreleased, index, 0);
  note_flushed(cycle, index);
  gm.open_packets += is_open(packet);
}

/* Places the discard of the release in cycle discard_cycle on an alike
   packet of the queue that has not left and that the rule allows: the
   youngest one that holds no discard yet, or else one that holds another
   discard, which in turn moves on to such a packet. A flush discards the
   youngest packets ahead of it, so the youngest is the likely one, but a
   discard of a later flush can already hold the only packet that an
   earlier flush's discard may take. */
static int place_discard(long long cycle, const struct packet *like, long long discard_cycle,
                         int depth)
{
  int found, any_alike, index;

  found = discard_candidate(&gm.queues[like->qid], like->iport, like->prio, like->cells,
                            like->headroom, discard_cycle, 1, &any_alike);
  if (found >= 0) {
    take_discard(cycle, found, discard_cycle);
    return 1;
  }
  if (depth == PLACE_DEPTH)
    return 0;
  for (index = gm.packet_count - 1; index >= 0; index--) {
    struct packet *holder = &gm.packets[index];

    if (holder->qid != like->qid || holder->state != PKT_ADMITTED || !holder->released ||
        holder->received || holder->visit == gm.visit ||
        !alike(holder, like->iport, like->prio, like->cells, like->headroom) ||
        !may_discard(holder, discard_cycle))
      continue;
    holder->visit = gm.visit;
    if (place_discard(cycle, like, holder->discard_cycle, depth + 1)) {
      holder->discard_cycle = discard_cycle;
      return 1;
    }
  }
  return 0;
}

/* A discard that the counts gave to a packet that then left belongs to an
   alike packet of its queue that has not left and that the flush or delete
   can have discarded at the cycle of the release */
static void hand_discard(long long cycle, struct packet *packet)
{
  int any_alike;

  gm.visit++;
  if (!place_discard(cycle, packet, packet->discard_cycle, 0)) {
    discard_candidate(&gm.queues[packet->qid], packet->iport, packet->prio, packet->cells,
                      packet->headroom, packet->discard_cycle, 1, &any_alike);
    if (any_alike < 0) {
      error(cycle, "seq %d (queue %d) left after a discard release was taken for it, and no alike "
            "packet of its queue is left to take that release", packet->seq, packet->qid);
      return;
    }
    error(cycle, "seq %d (queue %d) left after the release of cycle %lld was taken as its discard, "
          "and no alike packet of its queue that a flush or delete running then can have had "
          "ahead is left to take it", packet->seq, packet->qid, packet->discard_cycle);
    take_discard(cycle, any_alike, packet->discard_cycle);
  }
  packet->released = 0;
  gm.discards_handed++;
}

struct gmc_release gmc_decode_release(int rel)
{
  struct gmc_release release;

  release.shared = rel & 1;
  release.queue_share = (rel >> 1) & 1;
  release.headroom = (rel >> 2) & 1;
  release.cells = (rel >> 3) & 0x7F;
  release.prio = (rel >> 10) & 7;
  release.iport = (rel >> 13) & 0xF;
  release.qid = (rel >> 17) & 0xFFF;
  return release;
}

/* The release in the cycle due belongs to the packet that left. Returns 1
   when it does, and 0 after reporting a release that is not that packet's. */
static int egress_release(long long cycle, int index, const struct gmc_release *release)
{
  struct packet *packet = &gm.packets[index];
  struct queue *queue = &gm.queues[packet->qid];

  if (!release->shared || !release->queue_share || release->qid != packet->qid ||
      !alike(packet, release->iport, release->prio, release->cells, release->headroom)) {
    error(cycle, "seq %d (queue %d, port %d, priority %d, %d cells, headroom %d) left %d cycles "
          "before a release with rel_shared %d and rel_queue %d of queue %d, port %d, priority "
          "%d, %d cells, headroom %d", packet->seq, packet->qid, packet->iport, packet->prio,
          packet->cells, packet->headroom, EGRESS_RELEASE_LAG, release->shared,
          release->queue_share, release->qid, release->iport, release->prio, release->cells,
          release->headroom);
    packet->release_missed = 1;
    return 0;
  }
  gm.open_packets -= is_open(packet);
  packet->released = 1;
  gm.open_packets += is_open(packet);
  unlink_packet(&queue->unreleased, index, 0);
  gm.egress_releases++;
  gmc_give(cycle, release->qid, release->iport, release->prio, release->cells,
           release->headroom, 1, 1);
  return 1;
}

int gm_rel(long long cycle, int rel)
{
  struct gmc_release release = gmc_decode_release(rel);
  struct queue *queue = &gm.queues[release.qid];
  int errors = gm.errors;
  int index, found = -1;

  apply_due_settings(cycle);
  index = departure_due(cycle, 1);
  if (index >= 0 && egress_release(cycle, index, &release))
    return gm.errors - errors;
  index = gm_mcast_rel(cycle, &release);
  if (index >= 0)
    return index;
  if (!release.shared || !release.queue_share)
    error(cycle, "unicast release for queue %d has rel_shared %d and rel_queue %d", release.qid,
          release.shared, release.queue_share);

  /* Any other release is a discard of the oldest alike packet that has not
     left and that the rule allows to be discarded now */
  found = discard_candidate(queue, release.iport, release.prio, release.cells, release.headroom,
                            cycle, 0, &index);
  if (found < 0 && index >= 0) {
    error(cycle, "release (queue %d, port %d, priority %d, %d cells, headroom %d) is no egress "
          "release, and no flush or delete of the queue running now can have had an alike "
          "packet ahead (taken as seq %d)", release.qid, release.iport, release.prio,
          release.cells, release.headroom, gm.packets[index].seq);
    found = index;
  }
  if (found < 0)
    error(cycle, "release (queue %d, port %d, priority %d, %d cells, headroom %d) matches no "
          "admitted packet", release.qid, release.iport, release.prio, release.cells,
          release.headroom);
  else
    take_discard(cycle, found, cycle);

  if (release.queue_share) {
    give_back(cycle, "Q", &queue->cells, release.cells);
    give_back(cycle, "D", &gm.descriptors, 1);
  }
  if (release.shared) {
    give_back(cycle, "T", &gm.total, release.cells);
    if (release.headroom) {
      give_back(cycle, "H", &gm.headroom[release.iport][release.prio], release.cells);
    } else {
      give_back(cycle, "S", &gm.shared[release.iport][release.prio], release.cells);
      give_back(cycle, "P", &gm.pool[gm.cfg.pool[release.prio]], release.cells);
    }
  }
  return gm.errors - errors;
}

int gm_expected_verdict(void)
{
  return gm.expected;
}

void gm_pkt_sent(long long cycle, int seq, long long tuser, int framing_error)
{
  struct packet *packet;
  int mcast = (int)field(tuser, 0, 1);
  int slot;

  if (mcast && gm_mcast_sent(cycle, seq, tuser, framing_error)) {
    gm.sent++;
    return;
  }
  grow_tables();
  slot = seq_slot(seq);
  if (gm.seq_index[slot] >= 0) {
    error(cycle, "sequence number %d sent twice", seq);
    return;
  }
  gm.seq_index[slot] = gm.packet_count;
  packet = &gm.packets[gm.packet_count++];
  memset(packet, 0, sizeof *packet);
  packet->seq = seq;
  packet->qid = (int)field(tuser, 1, 12);
  packet->iport = (int)field(tuser, 13, 4);
  packet->prio = (int)field(tuser, 17, 3);
  packet->length = (int)field(tuser, 20, 14);
  packet->ecn = (int)field(tuser, 34, 1);
  packet->cells = (packet->length + CELL_BYTES - 1) / CELL_BYTES;
  packet->framing_error = framing_error != 0;
  packet->sent_cycle = cycle;
  packet->next_in_queue = -1;
  packet->next_unreleased = -1;
  gm.sent++;

  /* Only a bad length or the multicast flag stops the request */
  if (mcast || packet->length == 0 || packet->length > MTU_BYTES) {
    packet->state = PKT_NO_REQUEST;
    gm.malformed++;
    gm.drop_count++;
    return;
  }
  packet->state = PKT_WAIT_REQUEST;
  gm.open_packets++;
  if (packet->framing_error)
    gm.malformed++;
}

static void serve(struct flow *flow, int length)
{
  flow->bytes += length;
  flow->backlog--;
  if (gm.window_open && flow->member && flow->backlog == 0)
    flow->gaps++;
}

void gm_pkt_recv(long long cycle, int port, int seq, int qid, int length, int data_ok)
{
  struct packet *packet = find_packet(seq);
  struct queue *queue;
  int index;

  if (gm_mcast_recv(cycle, port, seq, qid, length, data_ok) >= 0) {
    gm.received++;
    return;
  }
  gm.received++;
  if (!data_ok)
    error(cycle, "seq %d on port %d: payload or tkeep wrong", seq, port);
  if (packet == NULL) {
    error(cycle, "packet on port %d has sequence number %d, which was never sent", port, seq);
    return;
  }
  if (packet->received) {
    error(cycle, "seq %d left the egress twice", seq);
    return;
  }
  gm.open_packets -= is_open(packet);
  packet->received = 1;
  if (packet->flushed) {
    packet->flushed = 0;
    gm.flushed--;
    gm_stats_flushed(cycle, packet->qid, -1);
  }
  if (packet->state == PKT_ADMITTED && !packet->framing_error && packet->released)
    hand_discard(cycle, packet);
  gm.open_packets += is_open(packet);
  if (packet->state != PKT_ADMITTED || packet->framing_error) {
    error(cycle, "seq %d (queue %d) left the egress but was %s", seq, packet->qid,
          packet->framing_error ? "malformed" : "never admitted");
    return;
  }
  note_departure(cycle, (int)(packet - gm.packets));
  if (qid != packet->qid || length != packet->length)
    error(cycle, "seq %d left with queue %d and length %d, sent with queue %d and length %d", seq,
          qid, length, packet->qid, packet->length);

  queue = &gm.queues[packet->qid];
  index = (int)(packet - gm.packets);
  if (gm_cmds_touched(packet->qid)) {
    recv_after_commands(cycle, packet, port);
  } else {
    if (port != queue->port)
      error(cycle, "seq %d of queue %d left by port %d, the queue is on port %d", seq, packet->qid,
            port, queue->port);
    if (queue->head != index && queue->head >= 0)
      error(cycle, "seq %d of queue %d left before the older seq %d", seq, packet->qid,
            gm.packets[queue->head].seq);
    unlink_packet(&queue->head, index, 1);
    fix_tail(queue);
  }
  gm_stats_sent(cycle, packet->qid, packet->length);
  serve(&queue->flow, packet->length);
  serve(&gm.classes[queue->port & 0xF][queue->cls & 7], packet->length);
}

int gm_outstanding(void)
{
  return gm.open_packets + gm_mcast_open();
}

int gm_expected_free_cells(void)
{
  return gm.num_cells - gm.total;
}

int gm_check_idle(long long cycle, int free_cells)
{
  int errors = gm.errors;
  int port, prio, pool, qid;

  apply_due_settings(cycle);
  departure_due(cycle, 0);
  if (gm.total != 0 || gm.descriptors != 0)
    error(cycle, "idle with T = %d and D = %d", gm.total, gm.descriptors);
  for (pool = 0; pool < NUM_POOLS; pool++)
    if (gm.pool[pool] != 0)
      error(cycle, "idle with P[%d] = %d", pool, gm.pool[pool]);
  for (port = 0; port < NUM_PORTS; port++)
    for (prio = 0; prio < NUM_PRIOS; prio++)
      if (gm.shared[port][prio] != 0 || gm.headroom[port][prio] != 0)
        error(cycle, "idle with S[%d][%d] = %d and H[%d][%d] = %d", port, prio,
              gm.shared[port][prio], port, prio, gm.headroom[port][prio]);
  for (qid = 0; qid < MAX_QUEUES; qid++)
    if (gm.queues[qid].cells != 0)
      error(cycle, "idle with Q[%d] = %d", qid, gm.queues[qid].cells);
  if (free_cells != gm.num_cells)
    error(cycle, "idle with %d free cells, expected %d", free_cells, gm.num_cells);
  return gm.errors - errors;
}

int gm_final(long long cycle)
{
  int errors = gm.errors;
  int waiting = 0, stuck = 0, unreleased = 0, i;

  departure_due(cycle, 0);
  for (i = 0; i < gm.packet_count; i++) {
    const struct packet *packet = &gm.packets[i];

    if (packet->state == PKT_WAIT_REQUEST && ++waiting <= LIST_LIMIT)
      error(cycle, "seq %d (queue %d) never got an admission request", packet->seq, packet->qid);
    if (packet->state != PKT_ADMITTED)
      continue;
    if (!packet->received && !packet->framing_error && !packet->flushed && ++stuck <= LIST_LIMIT)
      error(cycle, "seq %d (queue %d) was admitted and never left", packet->seq, packet->qid);
    if (!packet->released && ++unreleased <= LIST_LIMIT)
      error(cycle, "seq %d (queue %d) was admitted and never released", packet->seq, packet->qid);
  }
  gm_mcast_final(cycle);
  if (waiting > LIST_LIMIT || stuck > LIST_LIMIT || unreleased > LIST_LIMIT)
    error(cycle, "%d packets without a request, %d not left, %d not released in all", waiting,
          stuck, unreleased);
  return gm.errors - errors;
}

void gm_report(void)
{
  int code, dropped = 0;

  for (code = 0; code < NUM_CODES; code++)
    dropped += gm.dropped[code];
  printf("gm: sent %d, admitted %d, dropped %d, malformed %d, received %d, lost to reset %d\n",
         gm.sent, gm.admitted, dropped, gm.malformed, gm.received, gm.lost);
  for (code = ADM_DROP_DISABLED; code < NUM_CODES; code++)
    if (gm.dropped[code] != 0)
      printf("gm: dropped for %s: %d\n", code_name(code), gm.dropped[code]);
  printf("gm: unicast egress releases %d cycles after the last beat %d, discards handed on %d\n",
         EGRESS_RELEASE_LAG, gm.egress_releases, gm.discards_handed);
  printf("gm: verdict mismatches %d, errors %d\n", gm.mismatches, gm.errors);
  fflush(stdout);
}

int gm_errors(void)
{
  return gm.errors;
}

int gm_sent(void)
{
  return gm.sent;
}

int gm_admitted(void)
{
  return gm.admitted;
}

int gm_dropped(int code)
{
  int total = 0, i;

  if (code >= 0)
    return code < NUM_CODES ? gm.dropped[code] : 0;
  for (i = 0; i < NUM_CODES; i++)
    total += gm.dropped[i];
  return total;
}

int gm_drop_count(void)
{
  return gm.drop_count;
}

int gm_malformed(void)
{
  return gm.malformed;
}

int gm_received(void)
{
  return gm.received;
}

int gm_queue_cells(int qid)
{
  return qid >= 0 && qid < MAX_QUEUES ? gm.queues[qid].cells : -1;
}

/* Fairness */

static void open_flow(struct flow *flow)
{
  flow->window_bytes = flow->bytes;
  flow->member = 0;
  flow->gaps = 0;
}

void gm_fair_begin(long long cycle)
{
  int index;

  gm.window_open = 1;
  gm.window_cycle = cycle;
  for (index = 0; index < MAX_QUEUES; index++)
    open_flow(&gm.queues[index].flow);
  for (index = 0; index < NUM_PORTS * NUM_CLASSES; index++)
    open_flow(&gm.classes[index / NUM_CLASSES][index % NUM_CLASSES]);
}

void gm_fair_add(int qid)
{
  if (qid >= 0 && qid < MAX_QUEUES)
    gm.queues[qid].flow.member = 1;
}

void gm_fair_add_class(int port, int cls)
{
  if (port >= 0 && port < NUM_PORTS && cls >= 0 && cls < NUM_CLASSES)
    gm.classes[port][cls].member = 1;
}

int gm_fair_check(long long cycle)
{
  struct member {
    int id;
    const struct flow *flow;
    int quantum;
  } members[MAX_QUEUES + NUM_PORTS * NUM_CLASSES];
  int queues = 0, count = 0, violations = 0, index, i, j;
  int port = -1, cls = -1;
  double base, worst = -1e30;
  const char *kind;

  for (index = 0; index < MAX_QUEUES; index++) {
    const struct queue *queue = &gm.queues[index];

    if (!queue->flow.member)
      continue;
    if (!queue->live || queue->quantum == 0 || (count > 0 && (queue->port != port || queue->cls != cls))) {
      error(cycle, "fairness check: queue %d is not live with a quantum on the node of the others",
            index);
      return 1;
    }
    port = queue->port;
    cls = queue->cls;
    members[count].id = index;
    members[count].flow = &queue->flow;
    members[count++].quantum = queue->quantum;
    queues++;
  }
  for (index = 0; index < NUM_PORTS * NUM_CLASSES; index++) {
    int node_port = index / NUM_CLASSES, node_class = index % NUM_CLASSES;

    if (!gm.classes[node_port][node_class].member)
      continue;
    if (queues > 0 || gm.class_strict[node_port][node_class] ||
        gm.class_quantum[node_port][node_class] == 0 || (count > 0 && node_port != port)) {
      error(cycle, "fairness check: class %d of port %d is not a weighted class beside the others",
            node_class, node_port);
      return 1;
    }
    port = node_port;
    members[count].id = node_class;
    members[count].flow = &gm.classes[node_port][node_class];
    members[count++].quantum = gm.class_quantum[node_port][node_class];
  }
  if (!gm.window_open || count < 2) {
    error(cycle, "fairness check needs an open window and two members, has %d", count);
    return 1;
  }
  gm.window_open = 0;

  /* Queues of a class take turns at their grants, weighted classes gain their
     quanta together, so the grant counts differ by at most one or by none */
  kind = queues > 0 ? "queue" : "class";
  base = queues > 0 ? 3.0 : 2.0;
  for (i = 0; i < count; i++) {
    long long bytes = members[i].flow->bytes - members[i].flow->window_bytes;

    printf("gm fairness: %s %d bytes %lld quantum %d served/quantum %.2f longest %d\n", kind,
           members[i].id, bytes, members[i].quantum, (double)bytes / members[i].quantum,
           members[i].flow->max_length);
    if (members[i].flow->gaps != 0 || members[i].flow->backlog == 0) {
      error(cycle, "fairness check: %s %d ran empty in the window", kind, members[i].id);
      return 1;
    }
  }

  for (i = 0; i < count; i++)
    for (j = i + 1; j < count; j++) {
      const struct member *a = &members[i];
      const struct member *b = &members[j];
      double share_a = (double)(a->flow->bytes - a->flow->window_bytes) / a->quantum;
      double share_b = (double)(b->flow->bytes - b->flow->window_bytes) / b->quantum;
      double bound = base + (double)a->flow->max_length / a->quantum +
                     (double)b->flow->max_length / b->quantum;
      double gap = share_a > share_b ? share_a - share_b : share_b - share_a;

      if (gap - bound > worst)
        worst = gap - bound;
      if (gap > bound) {
        violations++;
        error(cycle, "%s %d and %s %d served %.2f and %.2f quanta, differ by more than %.2f", kind,
              a->id, kind, b->id, share_a, share_b, bound);
      }
    }
  printf("gm fairness: window from cycle %lld to %lld, %d %s members, margin of the worst pair "
         "%.2f quanta\n", gm.window_cycle, cycle, count, kind, -worst);
  fflush(stdout);
  return violations;
}

/* Core calls for the feature files */

void gmc_error(long long cycle, const char *format, ...)
{
  char line[512];
  va_list args;

  va_start(args, format);
  vsnprintf(line, sizeof line, format, args);
  va_end(args);
  error(cycle, "%s", line);
}

void *gmc_grow(void *items, int count, int *capacity, int first, size_t size)
{
  if (count < *capacity)
    return items;
  *capacity = *capacity ? 2 * *capacity : first;
  items = realloc(items, (size_t)*capacity * size);
  if (items == NULL) {
    printf("gm: out of memory\n");
    exit(1);
  }
  return items;
}

int gmc_num_queues(void)
{
  return gm.num_queues;
}

int gmc_num_cells(void)
{
  return gm.num_cells;
}

int gmc_queue_live(int qid)
{
  return qid >= 0 && qid < gm.num_queues && (gm.queues[qid].live || gm.queues[qid].live_seen);
}

int gmc_queue_port(int qid)
{
  return qid >= 0 && qid < MAX_QUEUES ? gm.queues[qid].port : -1;
}

int gmc_queue_profile(int qid)
{
  return qid >= 0 && qid < MAX_QUEUES ? gm.queues[qid].profile : 0;
}

int gmc_queue_cells(int qid)
{
  return qid >= 0 && qid < MAX_QUEUES ? gm.queues[qid].cells : 0;
}

int gmc_lossless(int prio)
{
  return gm.cfg.lossless[prio & 7];
}

int gmc_arrivals(void)
{
  return gm.packet_count;
}

void gmc_apply_settings(long long cycle)
{
  apply_due_settings(cycle);
}

/* Hooks for the flow-control and shaping references */

void gm_report_error(long long cycle, const char *format, ...)
{
  va_list args;

  gm.errors++;
  if (gm.errors <= PRINT_LIMIT) {
    printf("gm error at cycle %lld: ", cycle);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    printf("\n");
  } else if (gm.errors == PRINT_LIMIT + 1) {
    printf("gm: further errors are counted and not printed\n");
  }
  fflush(stdout);
}

void gm_apply_settings(long long cycle)
{
  apply_due_settings(cycle);
}

/* A copy decided while a create or delete of its queue is in flight may find
   the queue either way, as a unicast packet does */
int gmc_live_choices(int qid, long long sent, int choices[2])
{
  const struct queue *queue;
  int count = 1;

  if (qid < 0 || qid >= gm.num_queues) {
    choices[0] = 0;
    return 1;
  }
  queue = &gm.queues[qid];
  choices[0] = (queue->live || queue->live_seen) && !gm_cmds_dead(qid);
  if ((!queue->live_seen &&
       (queue->create_pending || (queue->live && sent <= queue->create_read_cycle))) ||
      gm_cmds_delete_free(qid))
    choices[count++] = !choices[0];
  return count;
}

void gmc_live_chosen(int qid, int live, int code)
{
  if (qid < 0 || qid >= gm.num_queues)
    return;
  if (!live && gm_cmds_delete_free(qid))
    gm_cmds_dead_seen(qid);
  if (live && code != ADM_DROP_DISABLED) {
    if (gm_cmds_dead(qid))
      gm_cmds_live_after_dead(qid);
    gm.queues[qid].live_seen = 1;
  }
}

int gmc_decide(int qid, int iport, int prio, int cells, int ecn, int later_copy)
{
  return gmc_decide_live(gmc_queue_live(qid), qid, iport, prio, cells, ecn, later_copy);
}

int gmc_decide_live(int live, int qid, int iport, int prio, int cells, int ecn, int later_copy)
{
  int pool = gm.cfg.pool[prio];
  long long room, threshold;
  int code;

  if (!live)
    return ADM_DROP_DISABLED << 1;
  if (!later_copy)
    return decide(live, gm.queues[qid].profile, qid, iport, prio, cells, ecn);

  /* The packet's cells are held already, so only the copy's own rules apply */
  if (gm.cfg.lossless[prio])
    return (gm.descriptors + 1 > gm.num_cells ? ADM_DROP_DESC : ADM_ADMIT) << 1;
  room = gm.cfg.pool_size[pool] - gm.pool[pool];
  if (room < 0)
    room = 0;
  code = gm.cfg.alpha[gm.queues[qid].profile];
  threshold = code >= 6 ? room << (code - 6) : room >> (6 - code);
  if (gm.queues[qid].cells + cells > threshold)
    return ADM_DROP_QUEUE << 1;
  if (gm.num_cells - gm.descriptors <= lossless_reserve())
    return ADM_DROP_DESC << 1;
  return gm_wred_decide(gm.queues[qid].profile, gm.queues[qid].cells, ecn) << 1;
}

void gmc_take(int qid, int iport, int prio, int cells, int headroom, int shared)
{
  gm.queues[qid].cells += cells;
  gm.descriptors++;
  if (!shared)
    return;
  gm.total += cells;
  if (headroom) {
    gm.headroom[iport][prio] += cells;
  } else {
    gm.shared[iport][prio] += cells;
    gm.pool[gm.cfg.pool[prio]] += cells;
  }
}

void gmc_give(long long cycle, int qid, int iport, int prio, int cells, int headroom,
              int queue_share, int shared)
{
  if (queue_share) {
    give_back(cycle, "Q", &gm.queues[qid].cells, cells);
    give_back(cycle, "D", &gm.descriptors, 1);
  }
  if (!shared)
    return;
  give_back(cycle, "T", &gm.total, cells);
  if (headroom) {
    give_back(cycle, "H", &gm.headroom[iport][prio], cells);
  } else {
    give_back(cycle, "S", &gm.shared[iport][prio], cells);
    give_back(cycle, "P", &gm.pool[gm.cfg.pool[prio]], cells);
  }
}

void gmc_count_verdict(int code)
{
  if (code == ADM_ADMIT || code == ADM_MARK) {
    gm.admitted++;
  } else {
    gm.dropped[code & 0xF]++;
    gm.drop_count++;
  }
}

void gmc_count_drop(void)
{
  gm.drop_count++;
}

void gmc_count_malformed(void)
{
  gm.malformed++;
}

/* Packets around flush, delete and move */

/* A released packet that has not left was discarded, if a flush or delete of
   its queue can have had it ahead. It keeps its place in the queue, since the
   discard may still turn out to be another alike packet's, and its order is
   then checked when it leaves. */
static void note_flushed(long long cycle, int index)
{
  struct packet *packet = &gm.packets[index];

  if (packet->received || packet->framing_error || packet->flushed ||
      !gm_cmds_flushable(packet->qid, packet->sent_cycle))
    return;
  packet->flushed = 1;
  gm.flushed++;
  gm_stats_flushed(cycle, packet->qid, 1);
}

/* A queue that was moved sends each port's packets in order, and one that was
   flushed may lose older packets that are still to be released */
static void recv_after_commands(long long cycle, struct packet *packet, int port)
{
  struct queue *queue = &gm.queues[packet->qid];
  int index = (int)(packet - gm.packets);
  unsigned allowed = gm_cmds_ports(packet->qid, packet->sent_cycle);
  int older, next, linked = 0;

  if (!(allowed >> port & 1))
    error(cycle, "seq %d of queue %d left by port %d, its queue had the ports 0x%04x since it was "
          "sent", packet->seq, packet->qid, port, allowed);
  if (packet->overtaken_ports >> port & 1)
    error(cycle, "seq %d of queue %d left by port %d after a younger packet of its queue on that "
          "port", packet->seq, packet->qid, port);
  if (packet->skipped)
    error(cycle, "seq %d of queue %d left after a younger packet took its place", packet->seq,
          packet->qid);

  for (older = queue->head; older >= 0; older = gm.packets[older].next_in_queue)
    linked |= older == index;
  for (older = queue->head; linked && older >= 0 && older != index; older = next) {
    struct packet *waiting = &gm.packets[older];

    next = waiting->next_in_queue;
    if (gm_cmds_may_overtake(packet->qid, waiting->sent_cycle, packet->sent_cycle, port)) {
      waiting->overtaken_ports |= 1 << port;
      continue;
    }
    if (gm_cmds_may_skip(packet->qid, waiting->sent_cycle, packet->sent_cycle)) {
      gm.open_packets -= is_open(waiting);
      waiting->skipped = 1;
      unlink_packet(&queue->head, older, 1);
      note_flushed(cycle, older);
      gm.open_packets += is_open(waiting);
      continue;
    }
    error(cycle, "seq %d of queue %d left before the older seq %d", packet->seq, packet->qid,
          waiting->seq);
  }
  unlink_packet(&queue->head, index, 1);
  fix_tail(queue);
}

int gm_flushed(void)
{
  return gm.flushed;
}

int gm_discards_handed(int mcast)
{
  return mcast ? gm_mcast_discards_handed() : gm.discards_handed;
}

int gm_shared_cells(int port, int prio)
{
  return gm.shared[port & 0xF][prio & 7];
}

int gm_headroom_cells(int port, int prio)
{
  return gm.headroom[port & 0xF][prio & 7];
}

int gm_prio_lossless(int prio)
{
  return gm.cfg.lossless[prio & 7];
}

int gm_prio_xoff(int prio)
{
  return gm.cfg.xoff[prio & 7];
}

int gm_prio_xon(int prio)
{
  return gm.cfg.xon[prio & 7];
}
