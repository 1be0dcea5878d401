/* Reference model of the queue commands, and the calls into the feature files */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gtm_model.h"
#include "gtm_model_core.h"

enum { QUEUES = 4096, PORTS = 16, OP_CREATE = 1, OP_DELETE = 3, OP_FLUSH = 4, OP_MOVE = 5 };

#define PENDING 0x7FFFFFFFFFFFFFFFLL

/* Creates, flushes, deletes and moves of a queue, from push to completion read */
struct step {
  int opcode;
  int port;
  int cls;
  long long push;
  long long end;
};

struct history {
  struct step *steps;
  int count;
  int capacity;
  int touched;
  int dead_seen;
  int revived;
};

static struct {
  int stats;
  int commands;
  int port_enabled[PORTS];
  struct history queues[QUEUES];
} ft;

/* Features of the build under test, kept across resets */
void gm_features(int wred, int mcast, int stats)
{
  gm_wred_build(wred);
  gm_mcast_build(mcast);
  ft.stats = stats;
  gm_stats_build(stats ? gmc_num_queues() : 0);
  gm_feat_reset(0);
}

void gm_feat_reset(long long cycle)
{
  int qid;

  for (qid = 0; qid < QUEUES; qid++) {
    ft.queues[qid].count = 0;
    ft.queues[qid].touched = 0;
    ft.queues[qid].dead_seen = 0;
    ft.queues[qid].revived = 0;
  }
  memset(ft.port_enabled, 0, sizeof ft.port_enabled);
  gm_wred_reset();
  gm_mcast_reset(cycle);
  gm_stats_reset();
}

void gm_feat_settings(long long cycle)
{
  gm_wred_settings(cycle);
}

int gm_feat_write_error(int addr, int data, int strb, int expect_error)
{
  expect_error = gm_mcast_write_error(addr, data, strb, expect_error);
  expect_error = gm_wred_write_error(addr, data, expect_error);
  if (ft.stats)
    expect_error = gm_stats_write_error(addr, data, expect_error);
  return expect_error;
}

void gm_feat_write(long long cycle, int addr, int data)
{
  if (addr >= 0x0100 && addr < 0x0140)
    ft.port_enabled[(addr - 0x0100) / 4] = data & 1;
  gm_mcast_write(cycle, addr, data);
  gm_wred_write(cycle, addr, data);
}

/* Commands */

void gm_cmds_build(int built)
{
  ft.commands = built;
}

int gm_cmds_built(void)
{
  return ft.commands;
}

int gm_cmds_port_enabled(int port)
{
  return port >= 0 && port < PORTS && ft.port_enabled[port];
}

void gm_cmds_pushed(long long cycle, int opcode, int qid, int port, int cls)
{
  struct history *history = &ft.queues[qid & (QUEUES - 1)];
  struct step *step;

  if (opcode != OP_CREATE && opcode != OP_DELETE && opcode != OP_FLUSH && opcode != OP_MOVE)
    return;
  history->steps = (struct step *)gmc_grow(history->steps, history->count, &history->capacity, 8,
                                           sizeof *history->steps);
  step = &history->steps[history->count++];
  step->opcode = opcode;
  step->port = port;
  step->cls = cls;
  step->push = cycle;
  step->end = PENDING;
  if (opcode == OP_CREATE) {
    history->dead_seen = 0;
    history->revived = 0;
  } else {
    history->touched = 1;
  }
}

void gm_cmds_completed(long long cycle, int opcode, int qid)
{
  struct history *history = &ft.queues[qid & (QUEUES - 1)];
  int index;

  for (index = 0; index < history->count; index++)
    if (history->steps[index].opcode == opcode && history->steps[index].end == PENDING) {
      history->steps[index].end = cycle;
      break;
    }
  if (opcode == OP_DELETE) {
    history->dead_seen = 0;
    history->revived = 0;
  }
}

/* A command that the block refused, although the model expected it to pass,
   is taken out so that its errors do not repeat on every packet */
void gm_cmds_cancel(int opcode, int qid)
{
  struct history *history = &ft.queues[qid & (QUEUES - 1)];
  int index;

  for (index = 0; index < history->count; index++)
    if (history->steps[index].opcode == opcode && history->steps[index].end == PENDING) {
      memmove(history->steps + index, history->steps + index + 1,
              (size_t)(history->count - index - 1) * sizeof *history->steps);
      history->count--;
      return;
    }
}

/* While a delete runs, the block may still find the queue live until it has
   once dropped a packet as disabled */
int gm_cmds_delete_free(int qid)
{
  const struct history *history = &ft.queues[qid & (QUEUES - 1)];
  int index;

  if (history->dead_seen)
    return 0;
  for (index = 0; index < history->count; index++)
    if (history->steps[index].opcode == OP_DELETE && history->steps[index].end == PENDING)
      return 1;
  return 0;
}

int gm_cmds_dead(int qid)
{
  const struct history *history = &ft.queues[qid & (QUEUES - 1)];

  return history->dead_seen && !history->revived;
}

void gm_cmds_dead_seen(int qid)
{
  ft.queues[qid & (QUEUES - 1)].dead_seen = 1;
}

/* A queue seen live after its delete was seen dead. With a create pushed
   behind the delete, the block has finished the delete and run the create
   before software read either completion, so the queue stays live. With
   only a create ahead of the delete, the disabled drop came before that
   create, so the delete has yet to make the queue not live. */
void gm_cmds_live_after_dead(int qid)
{
  struct history *history = &ft.queues[qid & (QUEUES - 1)];
  int index, deleting = 0;

  for (index = 0; index < history->count; index++) {
    const struct step *step = &history->steps[index];

    if (step->opcode == OP_DELETE && step->end == PENDING)
      deleting = 1;
    else if (step->opcode == OP_CREATE && step->end == PENDING && deleting) {
      history->revived = 1;
      return;
    }
  }
  history->dead_seen = 0;
}

int gm_cmds_touched(int qid)
{
  return ft.queues[qid & (QUEUES - 1)].touched;
}

/* Ports a packet can leave by: the port when it was sent, and the port of
   every move that it may be dequeued after. A packet sent after software
   read a move's completion is behind the move. */
unsigned gm_cmds_ports(int qid, long long sent)
{
  const struct history *history = &ft.queues[qid & (QUEUES - 1)];
  unsigned ports = 0;
  int index;

  for (index = 0; index < history->count; index++) {
    const struct step *step = &history->steps[index];

    if (step->opcode == OP_CREATE && (sent >= step->push || ports == 0))
      ports = 1u << step->port;
    else if (step->opcode == OP_MOVE && sent > step->end)
      ports = 1u << step->port;
    else if (step->opcode == OP_MOVE)
      ports |= 1u << step->port;
  }
  return ports;
}

/* The older packet can have been dequeued to another node before a move, or
   before a delete of a queue that was then created again on another node. A
   node of the same port and another class counts too, as the egress keeps
   each class's packets apart. The newer one may have been sent before the
   move too, since it takes the new node whenever it is dequeued after it,
   and its own port is checked apart. */
int gm_cmds_may_overtake(int qid, long long older_sent, long long newer_sent, int port)
{
  const struct history *history = &ft.queues[qid & (QUEUES - 1)];
  int index, node_port = -1, node_class = -1;

  (void)newer_sent;
  (void)port;
  for (index = 0; index < history->count; index++) {
    const struct step *step = &history->steps[index];

    if ((step->opcode == OP_MOVE || (step->opcode == OP_CREATE && node_port >= 0)) &&
        older_sent <= step->end && (step->port != node_port || step->cls != node_class))
      return 1;
    if (step->opcode == OP_CREATE || step->opcode == OP_MOVE) {
      node_port = step->port;
      node_class = step->cls;
    }
  }
  return 0;
}

/* The older packet can be ahead of a flush or delete and the newer one behind it */
int gm_cmds_may_skip(int qid, long long older_sent, long long newer_sent)
{
  const struct history *history = &ft.queues[qid & (QUEUES - 1)];
  int index;

  for (index = 0; index < history->count; index++) {
    const struct step *step = &history->steps[index];

    if ((step->opcode == OP_FLUSH || step->opcode == OP_DELETE) && older_sent <= step->end &&
        newer_sent >= step->push)
      return 1;
  }
  return 0;
}

/* A release in the cycle can be the discard of a packet sent then: a flush
   or delete of the queue has been pushed and its completion not yet read,
   and the packet can be ahead of it */
int gm_cmds_discardable(int qid, long long sent, long long cycle)
{
  const struct history *history = &ft.queues[qid & (QUEUES - 1)];
  int index;

  for (index = 0; index < history->count; index++) {
    const struct step *step = &history->steps[index];

    if ((step->opcode == OP_FLUSH || step->opcode == OP_DELETE) && step->push <= cycle &&
        cycle <= step->end && sent <= step->end)
      return 1;
  }
  return 0;
}

int gm_cmds_flushable(int qid, long long sent)
{
  const struct history *history = &ft.queues[qid & (QUEUES - 1)];
  int index;

  for (index = 0; index < history->count; index++) {
    const struct step *step = &history->steps[index];

    if ((step->opcode == OP_FLUSH || step->opcode == OP_DELETE) && sent <= step->end)
      return 1;
  }
  return 0;
}
