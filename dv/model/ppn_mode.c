#include <stdlib.h>
#include <string.h>

#include "ppn_model.h"
#include "ppn_stim.h"

enum { MaxStim = 4096 };

typedef struct {
  int tile;
  int value;
  int cycle;
  int tick;
} event_t;

typedef struct {
  int tile;
  int cycle;
  int side;
} loss_t;

typedef struct {
  int tile;
  int cycle;
  int src;
  int port;
} drop_t;

static event_t events[MaxStim];
static int event_count;
static loss_t losses[MaxStim];
static int loss_count;
static drop_t drops[MaxStim];
static int drop_count;

// tiles that missed the start, and the first cycle in which each can hear a decision
static int unstarted[StimTiles];
static int unstarted_from[StimTiles];

// mode sequence results
static int run_cycles;
static int net_mode[StimMaxCycles];
static int net_context[StimMaxCycles];
static int tile_mode[StimMaxCycles][StimTiles];

void ppn_model_stim_clear(void) {
  event_count = 0;
  loss_count = 0;
  drop_count = 0;
  memset(unstarted, 0, sizeof unstarted);
}

int ppn_model_stim_event(int tile, int value, int cycle, int tick) {
  if (tile < 0 || tile >= StimTiles || value < 0 || value > 255 || cycle < 0 || tick < 0) return -1;
  if (event_count == MaxStim) return -1;
  event_t *ev = &events[event_count++];
  ev->tile = tile;
  ev->value = value;
  ev->cycle = cycle;
  ev->tick = tick;
  return 0;
}

int ppn_model_stim_loss(int tile, int cycle, int side) {
  if (tile < 0 || tile >= StimTiles || cycle < 0 || side < 0 || side > 1) return -1;
  if (loss_count == MaxStim) return -1;
  losses[loss_count].tile = tile;
  losses[loss_count].cycle = cycle;
  losses[loss_count].side = side;
  loss_count++;
  return 0;
}

int ppn_model_stim_drop(int tile, int cycle, int src, int port) {
  if (tile < 0 || tile >= StimTiles || cycle < 0 || src < 0 || src >= StimTiles || port < 0 || port > 19) return -1;
  if (drop_count == MaxStim) return -1;
  drops[drop_count].tile = tile;
  drops[drop_count].cycle = cycle;
  drops[drop_count].src = src;
  drops[drop_count].port = port;
  drop_count++;
  return 0;
}

int stim_dropped(int tile, int cycle, int src, int port) {
  for (int k = 0; k < drop_count; k++)
    if (drops[k].tile == tile && drops[k].cycle == cycle && drops[k].src == src && drops[k].port == port) return 1;
  return 0;
}

int ppn_model_stim_unstarted(int tile, int cycle) {
  if (tile < 0 || tile >= StimTiles || cycle < 0) return -1;
  unstarted[tile] = 1;
  unstarted_from[tile] = cycle;
  return 0;
}

// the latest write at or before the tick wins; writes on one tick keep their order
int stim_event_level(int tile, int cycle, int tick) {
  int level = 0;
  int best_cycle = -1;
  int best_tick = -1;
  for (int k = 0; k < event_count; k++) {
    const event_t *ev = &events[k];
    if (ev->tile != tile) continue;
    if (ev->cycle > cycle || (ev->cycle == cycle && ev->tick > tick)) continue;
    if (ev->cycle > best_cycle || (ev->cycle == best_cycle && ev->tick >= best_tick)) {
      best_cycle = ev->cycle;
      best_tick = ev->tick;
      level = ev->value;
    }
  }
  return level;
}

int stim_lost(int tile, int cycle, int side) {
  for (int k = 0; k < loss_count; k++)
    if (losses[k].tile == tile && losses[k].cycle == cycle && losses[k].side == side) return 1;
  return stim_dropped(tile, cycle, side ? StimMgrB : StimMgrA, 19);
}

void stim_modes(stim_mode_t *modes) {
  memset(modes, 0, sizeof(stim_mode_t) * StimModes);
  for (int m = 0; m < StimModes; m++) {
    stim_mode_t *mode = &modes[m];
    mode->defined = ppn_model_next_mode(m, 0) >= 0;
    mode->branch = ppn_model_branch_instant(m);
    mode->first_decision = -1;
    for (int t = 0; t < StimTiles; t++) mode->cutoff[t] = -1;
    if (!mode->defined) continue;
    for (int k = 0; k < ppn_model_msg_count(m); k++) {
      int kind = ppn_model_msg(m, k, 7);
      int src = ppn_model_msg(m, k, 0);
      int dst = ppn_model_msg(m, k, 1);
      int instant = ppn_model_msg(m, k, 4);
      if (kind == 3 && (mode->cutoff[src] < 0 || instant < mode->cutoff[src])) mode->cutoff[src] = instant;
      if (kind == 4) {
        mode->decision_from[src == StimMgrB][dst] = 1;
        if (mode->first_decision < 0 || instant < mode->first_decision) mode->first_decision = instant;
      }
    }
  }
}

uint64_t decision_word(int cycle, int mode, int context) {
  return ((uint64_t)cycle & 0xFFFFFFFFFFFull) | (uint64_t)(mode & 7) << 44 | (uint64_t)(context & 0xFF) << 48;
}

// copies for another cycle are dropped; the rest must agree, and a running tile needs its own mode
int agree_next(int stopped, int own_mode, int copies, const uint64_t *words, int cycle) {
  uint64_t kept[4];
  int count = 0;
  for (int k = 0; k < copies && count < 4; k++)
    if ((words[k] & 0xFFFFFFFFFFFull) == ((uint64_t)cycle & 0xFFFFFFFFFFFull)) kept[count++] = words[k];
  if (!count) return -1;
  for (int k = 1; k < count; k++)
    if (kept[k] != kept[0]) return -1;
  int mode = (int)(kept[0] >> 44 & 7);
  int context = (int)(kept[0] >> 48 & 0xFF);
  if (!stopped && mode != own_mode) return -1;
  return ppn_model_next_mode(mode, context);
}

// message-level run: every report arrives, decision copies are lost only as listed
int ppn_model_mode_run(int cycles) {
  run_cycles = 0;
  if (ppn_model_cycle_len() <= 0 || cycles < 1 || cycles > StimMaxCycles) return -1;
  stim_mode_t modes[StimModes];
  stim_modes(modes);
  int own[StimTiles];
  for (int t = 0; t < StimTiles; t++) own[t] = unstarted[t] ? -1 : 0;
  int mode = 0;
  for (int c = 0; c < cycles; c++) {
    const stim_mode_t *info = &modes[mode];
    net_mode[c] = mode;
    for (int t = 0; t < StimTiles; t++) tile_mode[c][t] = own[t];

    // the manager's context: levels of every running tile at its cut-off tick
    int context = 0;
    for (int t = 0; t < StimTiles; t++)
      if (own[t] >= 0 && info->cutoff[t] >= 0) context |= stim_event_level(t, c, info->cutoff[t]);
    if (info->first_decision < 0) context = 0;
    net_context[c] = context;
    int next = ppn_model_next_mode(mode, context);

    uint64_t word = decision_word(c, mode, context);
    for (int t = 0; t < StimTiles; t++) {
      if (info->first_decision < 0) {
        own[t] = own[t] < 0 ? -1 : next;
        continue;
      }
      uint64_t words[2];
      int copies = 0;
      // a tile without time drops every copy
      for (int side = 0; side < 2 && (!unstarted[t] || c >= unstarted_from[t]); side++) {
        int attachment = side ? StimMgrB : StimMgrA;
        if (t == attachment || (info->decision_from[side][t] && !stim_lost(t, c, side))) words[copies++] = word;
      }
      own[t] = agree_next(own[t] < 0, own[t], copies, words, c);
    }
    mode = next;
  }
  run_cycles = cycles;
  return 0;
}

int ppn_model_mode_of(int cycle) {
  return cycle >= 0 && cycle < run_cycles ? net_mode[cycle] : -1;
}

int ppn_model_mode_context(int cycle) {
  return cycle >= 0 && cycle < run_cycles ? net_context[cycle] : -1;
}

int ppn_model_mode_tile(int cycle, int tile) {
  if (cycle < 0 || cycle >= run_cycles || tile < 0 || tile >= StimTiles) return -1;
  return tile_mode[cycle][tile];
}
