/* Batch launches of one START, as the scheduler chapter's batch rule gives them */
#include <stdlib.h>
#include <string.h>

#include "cmb_model_int.h"

/* Launcher cadence, the cycles from a choice to its launch, the sequencer's
   fill and drain around a batch's ops, and the delays from ctx_done to a free
   context and to the power coming back. A choice stands for the launch four
   cycles later, and backfill waits six cycles after a launch. */
#define LAUNCH_CYCLES   6
#define CHOICE_TO_LAUNCH 4
#define BACKFILL_WAIT   (LAUNCH_CYCLES + CHOICE_TO_LAUNCH)
#define FIRST_LAUNCH    25
#define BATCH_FILL      24
#define CONTEXT_FREE    1
#define POWER_BACK      3
#define NUM_CONTEXTS    4
#define MAX_GROUPS      CMB_MAX_MEMS

struct batch {
  int group;
  int context;
  int weight;
  long long end;
  int members;
  int member[CMB_MAX_MEMS];
};

struct sched_state {
  const struct cmb_sched_memory *list;
  int count;
  int collars;
  int free_budget;
  int pending[CMB_MAX_MEMS];
  int launched[CMB_MAX_MEMS];
  long long busy_until[MAX_GROUPS][NUM_CONTEXTS];
  int running;
  struct batch *batch;
  int batches;
};

/* Cycles of one memory of a type: its ops, its write gaps and its retention delays */
long long cmb_sched_type_cycles(int type)
{
  const struct cmb_stream *stream = cmb_stream_of(type);
  long long total = stream->total_gaps;
  int p;

  for (p = 0; p < stream->npass; p++)
    total += stream->pass[p].is_delay ? stream->pass[p].delay : stream->pass[p].ops;
  return total;
}

/* Rank order: more cycles first, then the lower type number */
static int ranks_before(int type_a, int type_b)
{
  long long a = cmb_sched_type_cycles(type_a), b = cmb_sched_type_cycles(type_b);

  return a != b ? a > b : type_a < type_b;
}

static int free_context(const struct sched_state *state, int group, long long now)
{
  int k;

  for (k = 0; k < NUM_CONTEXTS; k++)
    if (state->busy_until[group][k] <= now)
      return k;
  return -1;
}

static long long earliest_end(const struct sched_state *state, long long now)
{
  long long earliest = -1;
  int b;

  for (b = 0; b < state->batches; b++) {
    long long end = state->batch[b].end;

    if (end >= now && (earliest < 0 || end < earliest))
      earliest = end;
  }
  return earliest;
}

/* The candidate pair chosen at now, as a list index of one of its memories, or -1 */
static int choose(const struct sched_state *state, long long now, long long last_choice)
{
  int best = -1, backfill = -1, i, j;
  long long end = earliest_end(state, now);

  /* Candidates in rank order, then by group; i stands for its (group, type) pair */
  for (i = 0; i < state->count; i++) {
    const struct cmb_sched_memory *memory = &state->list[i];
    int group = memory->mem / state->collars, seen = 0;

    if (!state->pending[i] || free_context(state, group, now) < 0)
      continue;
    for (j = 0; j < i && !seen; j++)
      seen = state->pending[j] && state->list[j].type == memory->type && state->list[j].mem / state->collars == group;
    if (seen)
      continue;
    if (best < 0 || ranks_before(memory->type, state->list[best].type) ||
        (memory->type == state->list[best].type && group < state->list[best].mem / state->collars))
      best = i;
  }
  if (best < 0)
    return -1;
  if (cmb_charged_weight(state->list[best].type) <= state->free_budget)
    return best;

  /* Backfill: the first candidate in the same order that fits and ends in time */
  if (now - last_choice < BACKFILL_WAIT)
    return -1;
  for (i = 0; i < state->count; i++) {
    const struct cmb_sched_memory *memory = &state->list[i];
    int group = memory->mem / state->collars;

    if (!state->pending[i] || free_context(state, group, now) < 0)
      continue;
    if (cmb_charged_weight(memory->type) > state->free_budget)
      continue;
    if (end >= 0 && now + cmb_sched_type_cycles(memory->type) > end)
      continue;
    if (backfill < 0 || ranks_before(memory->type, state->list[backfill].type) ||
        (memory->type == state->list[backfill].type && group < state->list[backfill].mem / state->collars))
      backfill = i;
  }
  return backfill;
}

/* Runs the batch rule over the enabled memories. Each memory is launched
   passes times, each re-test joining the pending set once its batch is done.
   Fills session[i][p] for pass p of list entry i and returns the number of
   launches, or -1 when a memory's weight exceeds the budget. */
int cmb_sched_sessions(const struct cmb_sched_memory *list, int count, int collars, int budget,
                       int session[][CMB_MAX_PASSES + 1])
{
  struct sched_state state;
  long long now = FIRST_LAUNCH, last_choice = -BACKFILL_WAIT;
  int launches = 0, left = 0, i, b;

  memset(&state, 0, sizeof(state));
  state.list = list;
  state.count = count;
  state.collars = collars;
  state.free_budget = budget;
  for (i = 0; i < count; i++) {
    if (cmb_charged_weight(list[i].type) > budget)
      return -1;
    state.pending[i] = list[i].passes > 0;
    left += list[i].passes;
  }
  state.batch = (struct batch *)calloc((size_t)(left > 0 ? left : 1), sizeof(struct batch));

  while (left > 0) {
    long long next = -1;
    int chosen;

    /* Batches done: context free and re-tests pending, then the power back */
    for (b = 0; b < state.batches; b++) {
      struct batch *batch = &state.batch[b];

      if (batch->end + CONTEXT_FREE == now) {
        for (i = 0; i < batch->members; i++) {
          int entry = batch->member[i];

          if (state.launched[entry] < list[entry].passes)
            state.pending[entry] = 1;
        }
      }
      if (batch->end + POWER_BACK == now)
        state.free_budget += batch->weight;
    }

    chosen = now - last_choice >= LAUNCH_CYCLES ? choose(&state, now, last_choice) : -1;
    if (chosen >= 0) {
      struct batch *batch = &state.batch[state.batches++];
      int group = list[chosen].mem / collars, type = list[chosen].type, weight = cmb_charged_weight(type);

      batch->group = group;
      batch->context = free_context(&state, group, now);
      batch->end = now + cmb_sched_type_cycles(type) + BATCH_FILL;
      for (i = 0; i < count && state.free_budget >= weight; i++) {
        if (!state.pending[i] || list[i].type != type || list[i].mem / collars != group)
          continue;
        state.pending[i] = 0;
        session[i][++state.launched[i]] = launches;
        batch->member[batch->members++] = i;
        batch->weight += weight;
        state.free_budget -= weight;
        left--;
      }
      state.busy_until[group][batch->context] = batch->end + CONTEXT_FREE;
      last_choice = now;
      launches++;
      now++;
      continue;
    }

    /* Nothing to launch: on to the next cycle in which something changes */
    for (b = 0; b < state.batches; b++) {
      long long times[2] = {state.batch[b].end + CONTEXT_FREE, state.batch[b].end + POWER_BACK};

      for (i = 0; i < 2; i++)
        if (times[i] > now && (next < 0 || times[i] < next))
          next = times[i];
    }
    for (i = 0; i < 2; i++) {
      long long wait = last_choice + (i ? BACKFILL_WAIT : LAUNCH_CYCLES);

      if (wait > now && (next < 0 || wait < next))
        next = wait;
    }
    if (next < 0)
      break;
    now = next;
  }
  free(state.batch);
  return launches;
}
