#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "ppn_model.h"
#include "ppn_stim.h"

enum {
  Tiles = StimTiles,
  MeshX = 4,
  MeshY = 4,
  Modes = StimModes,
  Ports = 5,
  PortLocal = 4,
  Resources = 80,
  RouterBase = 16,
  LinkBase = 32,
  VerticalBase = LinkBase + 2 * (MeshX - 1) * MeshY,
  TimeMaster = 0,
  MgrA = StimMgrA,
  MgrB = StimMgrB,
  TxDelay = 3,
  RxDelay = 3,
  EjectDelay = 4,
  OmitWindow = 4,
  HeadWindow = 4,
  HeadToPublish = 5,
  ResultLag = 2,
  PendingSlots = 4,
  DiagEvalTicks = 96,
  ReportRecords = 12,
  StoppedBit = 20,
  MaxHeld = 2,
  MaskBoundaries = 2,
  RecordLsb = 144,
  RecordBits = 30,
  MaxWords = 8,
  MaxFlits = MaxWords + 2,
  GuardLimit = 2,
  MaxCopies = 4,
  EndSlots = 8,
  MaxCycles = StimMaxCycles,
  StartupBit = 61,
  CtlLatency = 3
};

enum { ResultGood, ResultOmission, ResultCorruption, ResultDelay, ResultMisroute, Results };
enum { FaultNone, FaultDrop, FaultCorrupt, FaultDelay, FaultMisroute };
enum { KindData, KindSync, KindProbe, KindReport, KindDecision };
enum { GuardIdle, GuardPass, GuardDrop };
enum { EvalNone, EvalNamed, EvalGroup };
enum { FenceNone, FenceApplied, FenceRefused };

typedef struct {
  unsigned char valid;
  unsigned char head;
  unsigned char tail;
  unsigned char poison;
  uint64_t data;
  int tag;
} flit_t;

// resource sets: bit r of ids 0 to 79
typedef struct {
  uint64_t bits[2];
} resset_t;

static void set_add(resset_t *set, int res) { set->bits[res >> 6] |= 1ull << (res & 63); }
static int set_has(const resset_t *set, int res) { return (int)(set->bits[res >> 6] >> (res & 63) & 1); }
static int set_empty(const resset_t *set) { return !set->bits[0] && !set->bits[1]; }

// mesh geometry, ports 0 north, 1 east, 2 south, 3 west
static int step(int tile, int dir) {
  int x = tile % MeshX;
  int y = tile / MeshX;
  switch (dir) {
    case 0: y--; break;
    case 1: x++; break;
    case 2: y++; break;
    case 3: x--; break;
    default: return -1;
  }
  if (x < 0 || x >= MeshX || y < 0 || y >= MeshY) return -1;
  return y * MeshX + x;
}

static int link_id(int tile, int dir) {
  int x = tile % MeshX;
  int y = tile / MeshX;
  switch (dir) {
    case 1: return LinkBase + 2 * ((MeshX - 1) * y + x);
    case 3: return LinkBase + 2 * ((MeshX - 1) * y + x - 1) + 1;
    case 2: return VerticalBase + 2 * (MeshX * y + x);
    default: return VerticalBase + 2 * (MeshX * (y - 1) + x) + 1;
  }
}

// sending router and port of a link id
static int link_from(int res, int *dir) {
  for (int t = 0; t < Tiles; t++)
    for (int d = 0; d < 4; d++)
      if (step(t, d) >= 0 && link_id(t, d) == res) {
        *dir = d;
        return t;
      }
  return -1;
}

static int turn(int heading, int code) {
  if (code == 1) return (heading + 3) & 3;
  if (code == 2) return (heading + 1) & 3;
  return heading;
}

// path of a route as the path decoder gives it; 0 when it leaves the mesh or never ejects
static int path_of(int src, uint32_t route, resset_t *set) {
  memset(set, 0, sizeof *set);
  set_add(set, src);
  set_add(set, RouterBase + src);
  int tile = src;
  int heading = (int)(route & 3);
  for (int hop = 0; hop < 12; hop++) {
    int next = step(tile, heading);
    if (next < 0) return 0;
    set_add(set, link_id(tile, heading));
    set_add(set, RouterBase + next);
    tile = next;
    int code = (int)(route >> (2 * (hop + 1)) & 3);
    if (code == 3) return 1;
    heading = turn(heading, code);
  }
  return 0;
}

// bit fields of a report payload
static uint64_t get_bits(const uint64_t *words, int lsb, int width) {
  uint64_t value = 0;
  for (int k = 0; k < width; k++) {
    int bit = lsb + k;
    value |= (words[bit >> 6] >> (bit & 63) & 1) << k;
  }
  return value;
}

static void set_bits(uint64_t *words, int lsb, int width, uint64_t value) {
  for (int k = 0; k < width; k++) {
    int bit = lsb + k;
    uint64_t mask = 1ull << (bit & 63);
    if (value >> k & 1)
      words[bit >> 6] |= mask;
    else
      words[bit >> 6] &= ~mask;
  }
}

static uLong crc_word(uLong crc, uint64_t word) {
  unsigned char bytes[8];
  for (int k = 0; k < 8; k++) bytes[k] = (unsigned char)(word >> (8 * k));
  return crc32(crc, bytes, 8);
}

// diagnosis

typedef struct {
  int weight;
  int decay;
  int threshold;
  int margin;
  int s[Resources];
  int n[Resources];
  int m[Resources];
  int good[Resources];
  int fenced[Resources];
  int mask[Resources];
  int cls[Resources];
  int charged[Resources];
  int taken[Tiles];
  int stopped[Tiles];
  int candidate[Tiles];
  resset_t charge[Tiles];
  int held;
  int was_held;
  int kind;
  int count;
  int ids[3];
  int named_class;
} diag_t;

static void diag_init(diag_t *diag, int weight, int decay, int threshold, int margin) {
  memset(diag, 0, sizeof *diag);
  diag->weight = weight;
  diag->decay = decay;
  diag->threshold = threshold;
  diag->margin = margin;
}

// first copy of a tile's report in the cycle; returns its event bits, or -1 when not taken
static int diag_take(diag_t *diag, int src, const uint64_t *words) {
  if (diag->taken[src]) return -1;
  diag->taken[src] = 1;
  if (words[0] >> StoppedBit & 1) diag->stopped[src] = 1;
  for (int r = 0; r < Resources; r++)
    if (r < 64 ? words[1] >> r & 1 : words[2] >> (r - 64) & 1) diag->good[r] = 1;
  for (int i = 0; i < ReportRecords; i++) {
    uint64_t record = get_bits(words, RecordLsb + RecordBits * i, RecordBits);
    uint32_t route = (uint32_t)(record >> 6);
    if (!route) continue;
    int source = (int)(record >> 2 & 15);
    resset_t path;
    if (!path_of(source, 3u << 24 | route, &path)) continue;
    int blocked = 0;
    for (int r = 0; r < Resources; r++)
      if (set_has(&path, r) && (diag->fenced[r] || diag->mask[r])) blocked = 1;
    if (blocked) continue;
    for (int r = 0; r < Resources; r++) {
      if (!set_has(&path, r)) continue;
      if (diag->n[r] < 255) diag->n[r]++;
      if (diag->candidate[source] && diag->m[r] < 255) diag->m[r]++;
      diag->cls[r] = (int)(record & 3) + 1;
      set_add(&diag->charge[source], r);
    }
  }
  return (int)(words[0] & 0xFF);
}

// a silent tile with charges and no stopped report holds the evaluation, at most twice in a row
static int diag_holds(const diag_t *diag) {
  if (diag->held >= MaxHeld) return 0;
  for (int t = 0; t < Tiles; t++)
    if (!diag->taken[t] && !diag->stopped[t] && !set_empty(&diag->charge[t])) return 1;
  return 0;
}

static int diag_evaluate(diag_t *diag) {
  diag->kind = EvalNone;
  diag->count = 0;
  diag->ids[0] = diag->ids[1] = diag->ids[2] = -1;
  diag->named_class = 0;
  memset(diag->charged, 0, sizeof diag->charged);
  diag->was_held = diag_holds(diag);
  if (diag->was_held) {
    diag->held++;
    for (int t = 0; t < Tiles; t++)
      if (!diag->taken[t]) diag->candidate[t] = 1;
    memset(diag->taken, 0, sizeof diag->taken);
    return diag->kind;
  }
  diag->held = 0;

  // the candidates' own records are taken out when every candidate with records reported its stop
  int discount = 1;
  for (int t = 0; t < Tiles; t++)
    if (diag->candidate[t] && !diag->stopped[t] && !set_empty(&diag->charge[t])) discount = 0;

  // a stopped report whose records stay in the counts vouches for every resource they charged
  for (int t = 0; t < Tiles; t++)
    if (diag->stopped[t] && !(discount && diag->candidate[t]))
      for (int r = 0; r < Resources; r++)
        if (set_has(&diag->charge[t], r)) diag->good[r] = 1;

  for (int r = 0; r < Resources; r++) {
    int count = discount ? diag->n[r] - diag->m[r] : diag->n[r];
    diag->charged[r] = diag->n[r] > 0;
    if (diag->fenced[r] || diag->mask[r]) continue;
    if (count > 0 && !diag->good[r]) {
      int s = diag->s[r] + diag->weight * count;
      diag->s[r] = s > 255 ? 255 : s;
    } else {
      int s = diag->s[r] - diag->decay;
      diag->s[r] = s < 0 ? 0 : s;
    }
  }
  for (int t = 0; t < Tiles; t++) diag->candidate[t] = !diag->taken[t];
  memset(diag->n, 0, sizeof diag->n);
  memset(diag->m, 0, sizeof diag->m);
  memset(diag->good, 0, sizeof diag->good);
  memset(diag->taken, 0, sizeof diag->taken);
  memset(diag->stopped, 0, sizeof diag->stopped);
  memset(diag->charge, 0, sizeof diag->charge);

  // three largest, ties to the lower id
  int top[3] = {-1, -1, -1};
  for (int r = 0; r < Resources; r++) {
    if (diag->fenced[r] || diag->mask[r]) continue;
    for (int k = 0; k < 3; k++) {
      if (top[k] < 0 || diag->s[r] > diag->s[top[k]]) {
        for (int j = 2; j > k; j--) top[j] = top[j - 1];
        top[k] = r;
        break;
      }
    }
  }
  if (top[0] < 0 || top[1] < 0) return diag->kind;
  int s1 = diag->s[top[0]];
  int s2 = diag->s[top[1]];
  int s3 = top[2] >= 0 ? diag->s[top[2]] : 0;
  if (s1 < diag->threshold) return diag->kind;
  diag->ids[0] = top[0];
  if (s1 - s2 >= diag->margin) {
    diag->kind = EvalNamed;
    diag->count = 1;
    diag->named_class = diag->cls[top[0]];
    for (int r = 0; r < Resources; r++)
      if (r != top[0] && !diag->fenced[r]) diag->s[r] = 0;
  } else {
    diag->kind = EvalGroup;
    diag->count = 2;
    diag->ids[1] = top[1];
    if (top[2] >= 0 && s1 - s3 < diag->margin) {
      diag->ids[2] = top[2];
      diag->count = 3;
    }
  }
  return diag->kind;
}

// a lifted fence zeroes the suspicion and masks the resource for two boundaries; returns 0 when it was not fenced
static int diag_lift(diag_t *diag, int res) {
  if (!diag->fenced[res]) return 0;
  diag->fenced[res] = 0;
  diag->s[res] = 0;
  diag->mask[res] = MaskBoundaries;
  return 1;
}

static void diag_boundary(diag_t *diag) {
  for (int r = 0; r < Resources; r++)
    if (diag->mask[r]) diag->mask[r]--;
}

// a fence that would leave no working attachment is refused
static int fence_refused(const int *fenced, int res) {
  int a_out = fenced[MgrA] || fenced[RouterBase + MgrA];
  int b_out = fenced[MgrB] || fenced[RouterBase + MgrB];
  if ((res == MgrA || res == RouterBase + MgrA) && b_out) return 1;
  if ((res == MgrB || res == RouterBase + MgrB) && a_out) return 1;
  return 0;
}

// direct access to the diagnosis algorithm
static diag_t direct;
static uint64_t direct_words[8];

void ppn_model_diag_reset(int weight, int decay, int threshold, int margin) {
  diag_init(&direct, weight, decay, threshold, margin);
  memset(direct_words, 0, sizeof direct_words);
}

void ppn_model_diag_word(int idx, long long value) {
  if (idx >= 0 && idx < 8) direct_words[idx] = (uint64_t)value;
}

int ppn_model_diag_take(int src) {
  if (src < 0 || src >= Tiles) return -1;
  return diag_take(&direct, src, direct_words) >= 0;
}

int ppn_model_diag_fence(int res, int fenced) {
  if (res < 0 || res >= Resources) return -1;
  direct.fenced[res] = fenced != 0;
  return 0;
}

int ppn_model_diag_clear(int res) {
  if (res < 0 || res >= Resources) return -1;
  return diag_lift(&direct, res);
}

void ppn_model_diag_boundary(void) { diag_boundary(&direct); }

int ppn_model_diag_evaluate(void) { return diag_evaluate(&direct); }

int ppn_model_diag_held(void) { return direct.was_held; }

static int diag_field(const diag_t *diag, int field) {
  switch (field) {
    case 0: return diag->kind;
    case 1: return diag->count;
    case 2: return diag->ids[0];
    case 3: return diag->ids[1];
    case 4: return diag->ids[2];
    case 5: return diag->named_class;
    default: return -1;
  }
}

int ppn_model_diag_out(int field) { return diag_field(&direct, field); }

int ppn_model_diag_suspicion(int res) { return res >= 0 && res < Resources ? direct.s[res] : -1; }

int ppn_model_diag_charged(int res) { return res >= 0 && res < Resources ? direct.charged[res] : -1; }

// flit-level simulation

typedef struct {
  int src;
  int dst;
  int port;
  int words;
  int instant;
  int delivery;
  int hops;
  int kind;
  int paired;
  int copy;
  int partner;
  uint32_t route;
  resset_t path;
} msg_t;

typedef struct {
  int count;
  msg_t *msgs;
  int *rx_pos;
  int *tx[Tiles];
  int tx_count[Tiles];
  int *rx[Tiles];
  int rx_count[Tiles];
  int *windows[Tiles];
  int window_count[Tiles];
} table_t;

typedef struct {
  int open;
  int drop;
  int out;
} input_t;

typedef struct {
  int valid;
  int crc_ok;
  int dst_ok;
  uint64_t head;
  uint64_t words[MaxWords];
  int tag;
  int slot;
  int match;
} end_t;

// one cycle of a tile's monitor, kept until its last result is decided
typedef struct {
  int cycle;
  int mode;
  int checking;
  int finished;
  unsigned char *claimed;
  unsigned char *decided;
  unsigned char *published;
  unsigned char *done;
  int count[Results];
  int failures;
  uint32_t records[ReportRecords];
  resset_t good;
} mon_t;

typedef struct {
  int valid;
  int slot;
  int result;
  int match;
  int src;
  uint32_t route;
  resset_t path;
} pending_t;

typedef struct {
  int mode;
  int stopped;
  int next_mode;

  int tx_next;
  int sending;
  int64_t fire;
  int flits;
  flit_t out[MaxFlits];
  flit_t ni_prev;
  int reported;

  int guard;
  int run;
  int cycle_violation;
  int cut;
  int fail_silent;
  int lose_time;
  flit_t guard_out;

  int ej_open;
  uint64_t ej_head;
  uint64_t ej_words[MaxWords];
  int ej_count;
  int ej_bad;
  uLong ej_crc;
  int ej_tag;
  int ej_slot;
  int ej_match;
  end_t ends[EndSlots];

  mon_t mon[2];
  pending_t pending[PendingSlots];
  int mismatch;
  int timed_ok;

  int resync;
  int64_t time_offset;
  int syncs_taken;
  int sync_source;

  int copies;
  uint64_t copy_words[MaxCopies];
} tile_t;

typedef struct {
  int mode;
  int context;
  uint64_t decision;
  int tile_mode[Tiles];
  int stopped[Tiles];
  int cut[Tiles];
  int fail_silent[Tiles];
  int count[Tiles][Results];
  int overflow[Tiles];
  int records[Tiles];
  uint32_t record[Tiles][ReportRecords];
  uint64_t report[Tiles][8];
  int report_copy[Tiles][2];
  int report_taken[Tiles];
  int decision_copy[Tiles][2];
  int s[Resources];
  int fenced[Resources];
  int eval_kind;
  int eval_count;
  int eval_ids[3];
  int eval_class;
  int eval_fence;
  int eval_held;
  int published[Tiles][16];
  int publication[Tiles][16][2][3];
} cycle_t;

typedef struct {
  int kind;
  int site;
  int cycle;
  int tick;
  int permanent;
  int ends;
  int end_cycle;
  int end_tick;
} fault_t;

// a firmware write: FENCE_CLEAR, FENCE_SET, GUARD_CLEAR or RESYNC, by the tick on which it completes
enum { ActionFenceClear, ActionFenceSet, ActionGuardClear, ActionResync };
enum { MaxActions = 64, ActionLag = 2, GuardClearLag = 3 };

typedef struct {
  int action;
  int target;
  int cycle;
  int tick;
} action_t;

// a TX message of a tile that leaves as a sync-kind message with the given payload
enum { MaxForeign = 8 };

typedef struct {
  int tile;
  int cycle;
  int instant;
  int startup;
  uint64_t words[2];
} foreign_t;

enum { LogRefused = 6, LogManual = 7, LogGroup = 5, MaxLog = 1024 };

typedef struct {
  int cls;
  int res;
  int cycle;
} log_entry_t;

typedef struct {
  fault_t fault;
  int64_t epoch;
  uint64_t tx_words[Tiles][16][MaxWords];
  int weight, decay, threshold, margin;
  int fault_code[Resources];
  int action_count;
  action_t actions[MaxActions];
  int foreign_count;
  foreign_t foreign[MaxForeign];
} setup_t;

static setup_t setup = {{FaultNone, 0, 0, 0, 0, 0, 0, 0}, 0, {{{0}}}, 1, 1, 4, 2, {0}, 0, {{0, 0, 0, 0}}, 0, {{0, 0, 0, 0, {0, 0}}}};

static table_t tables[Modes];
static stim_mode_t mode_info[Modes];
static tile_t tiles[Tiles];
static input_t inputs[Tiles][Ports];
static flit_t scheduled[3][Tiles][Ports];
static flit_t out_prev[Tiles][Ports];
static int fence_in[Tiles][Ports];
static int fence_out[Tiles][Ports];
static diag_t diag;
static int cycle_len;
static int eval_tick;
static int fault_site_tile;
static int fault_site_router;
static int fault_link_tile;
static int fault_link_dir;
static int64_t fault_start;
static int64_t fault_end;
static int collisions;
static int route_errors;
static int single_copy[Tiles];

// source rule 13 runs one cycle of a chosen mode without the caller's stimulus
static int start_mode;
static int rule_check;
static int64_t tick_limit;
static int route_error_ticks[Tiles];

static cycle_t *cycles_out;
static int cycles_done;
static int detect_cycle;
static int local_cycle;

// recovery actions waiting for their tick
enum { MaxPending = 8 };
static int64_t fence_tick[MaxPending];
static int fence_res[MaxPending];
static int fence_count;
static int fault_field;
static log_entry_t log_entries[MaxLog];
static int log_count;
static int last_group[4];

static void log_add(int cls, int res, int cycle) {
  if (log_count == MaxLog) return;
  log_entries[log_count].cls = cls;
  log_entries[log_count].res = res;
  log_entries[log_count].cycle = cycle;
  log_count++;
}

void ppn_model_sim_clear(void) {
  memset(&setup, 0, sizeof setup);
  setup.weight = 1;
  setup.decay = 1;
  setup.threshold = 4;
  setup.margin = 2;
}

int ppn_model_sim_fault(int kind, int site, int cycle, int tick, int permanent) {
  if (kind < FaultNone || kind > FaultMisroute || site < 0 || site >= Resources || cycle < 0 || tick < 0)
    return -1;
  setup.fault.kind = kind;
  setup.fault.site = site;
  setup.fault.cycle = cycle;
  setup.fault.tick = tick;
  setup.fault.permanent = permanent != 0;
  setup.fault.ends = 0;
  return 0;
}

int ppn_model_sim_fault_end(int cycle, int tick) {
  if (cycle < 0 || tick < 0) return -1;
  setup.fault.ends = 1;
  setup.fault.end_cycle = cycle;
  setup.fault.end_tick = tick;
  return 0;
}

void ppn_model_sim_epoch(long long epoch) { setup.epoch = epoch; }

int ppn_model_sim_action(int action, int target, int cycle, int tick) {
  if (action < ActionFenceClear || action > ActionResync || target < 0 || cycle < 0 || tick < 0) return -1;
  if (target >= (action >= ActionGuardClear ? Tiles : Resources)) return -1;
  if (setup.action_count == MaxActions) return -1;
  action_t *entry = &setup.actions[setup.action_count++];
  entry->action = action;
  entry->target = target;
  entry->cycle = cycle;
  entry->tick = tick;
  return 0;
}

int ppn_model_sim_foreign(int tile, int cycle, int instant, long long word0, long long word1, int startup) {
  if (tile < 0 || tile >= Tiles || cycle < 0 || instant < 0 || setup.foreign_count == MaxForeign) return -1;
  foreign_t *entry = &setup.foreign[setup.foreign_count++];
  entry->tile = tile;
  entry->cycle = cycle;
  entry->instant = instant;
  entry->startup = startup != 0;
  entry->words[0] = (uint64_t)word0;
  entry->words[1] = (uint64_t)word1;
  return 0;
}

int ppn_model_sim_tx_word(int tile, int port, int word, long long value) {
  if (tile < 0 || tile >= Tiles || port < 0 || port > 15 || word < 0 || word >= MaxWords) return -1;
  setup.tx_words[tile][port][word] = (uint64_t)value;
  return 0;
}

int ppn_model_sim_diag_config(int weight, int decay, int threshold, int margin) {
  if (weight < 0 || weight > 15 || decay < 0 || decay > 15 || threshold < 0 || threshold > 255 ||
      margin < 0 || margin > 255)
    return -1;
  setup.weight = weight;
  setup.decay = decay;
  setup.threshold = threshold;
  setup.margin = margin;
  return 0;
}

int ppn_model_sim_fault_code(int res, int code) {
  if (res < 0 || res >= Resources || code < 0 || code > 255) return -1;
  setup.fault_code[res] = code;
  return 0;
}

// tables of the loaded image

static void free_tables(void) {
  for (int m = 0; m < Modes; m++) {
    free(tables[m].msgs);
    free(tables[m].rx_pos);
    for (int t = 0; t < Tiles; t++) {
      free(tables[m].tx[t]);
      free(tables[m].rx[t]);
      free(tables[m].windows[t]);
    }
  }
  memset(tables, 0, sizeof tables);
}

static table_t *sort_table;

static int by_instant(const void *a, const void *b) {
  const msg_t *x = &sort_table->msgs[*(const int *)a];
  const msg_t *y = &sort_table->msgs[*(const int *)b];
  if (x->instant != y->instant) return x->instant - y->instant;
  return *(const int *)a - *(const int *)b;
}

static int by_delivery(const void *a, const void *b) {
  const msg_t *x = &sort_table->msgs[*(const int *)a];
  const msg_t *y = &sort_table->msgs[*(const int *)b];
  if (x->delivery != y->delivery) return x->delivery - y->delivery;
  return *(const int *)a - *(const int *)b;
}

static int build_tables(void) {
  free_tables();
  stim_modes(mode_info);
  int max_rx = 1;
  for (int m = 0; m < Modes; m++) {
    table_t *table = &tables[m];
    if (!mode_info[m].defined) continue;
    table->count = ppn_model_msg_count(m);
    table->msgs = (msg_t *)calloc((size_t)table->count + 1, sizeof(msg_t));
    for (int k = 0; k < table->count; k++) {
      msg_t *msg = &table->msgs[k];
      msg->src = ppn_model_msg(m, k, 0);
      msg->dst = ppn_model_msg(m, k, 1);
      msg->port = ppn_model_msg(m, k, 2);
      msg->words = ppn_model_msg(m, k, 3);
      msg->instant = ppn_model_msg(m, k, 4);
      msg->delivery = ppn_model_msg(m, k, 5);
      msg->hops = ppn_model_msg(m, k, 6);
      msg->kind = ppn_model_msg(m, k, 7);
      msg->paired = ppn_model_msg(m, k, 9);
      msg->copy = ppn_model_msg(m, k, 10);
      msg->partner = ppn_model_msg(m, k, 11);
      msg->route = (uint32_t)(ppn_model_head(m, k, 0) & 0x3FFFFFF);
      path_of(msg->src, msg->route, &msg->path);
    }
    sort_table = table;
    table->rx_pos = (int *)calloc((size_t)table->count + 1, sizeof(int));
    for (int t = 0; t < Tiles; t++) {
      table->tx[t] = (int *)malloc(sizeof(int) * ((size_t)table->count + 1));
      table->rx[t] = (int *)malloc(sizeof(int) * ((size_t)table->count + 1));
      for (int k = 0; k < table->count; k++) {
        if (table->msgs[k].src == t) table->tx[t][table->tx_count[t]++] = k;
        if (table->msgs[k].dst == t) table->rx[t][table->rx_count[t]++] = k;
      }
      qsort(table->tx[t], (size_t)table->tx_count[t], sizeof(int), by_instant);
      qsort(table->rx[t], (size_t)table->rx_count[t], sizeof(int), by_delivery);
      for (int k = 0; k < table->rx_count[t]; k++) table->rx_pos[table->rx[t][k]] = k;
      if (table->rx_count[t] > max_rx) max_rx = table->rx_count[t];

      int root = ppn_model_guard_root(t, m);
      int end = root;
      while (end < ppn_model_window_count(t) && !((uint32_t)ppn_model_window(t, end) >> 31)) end++;
      table->window_count[t] = end - root + 1;
      table->windows[t] = (int *)malloc(sizeof(int) * 2 * (size_t)table->window_count[t]);
      for (int w = 0; w < table->window_count[t]; w++) {
        uint32_t window = (uint32_t)ppn_model_window(t, root + w);
        table->windows[t][2 * w] = (int)(window & 0xFFFFF);
        table->windows[t][2 * w + 1] = (int)(window >> 20 & 0x7FF);
      }
    }
  }
  return max_rx;
}

static int window_open(int tile, int mode, int tick) {
  const table_t *table = &tables[mode];
  for (int w = 0; w < table->window_count[tile]; w++) {
    int start = table->windows[tile][2 * w];
    if (start <= tick && tick < start + table->windows[tile][2 * w + 1]) return 1;
  }
  return 0;
}

// fault nets

// a one-flit delay holds the flit of its start tick for one tick, so it acts on two ticks
static int fault_active(int64_t g) {
  if (setup.fault.kind == FaultNone) return 0;
  if (setup.fault.permanent) return g >= fault_start && (!setup.fault.ends || g < fault_end);
  return g == fault_start || (setup.fault.kind == FaultDelay && g == fault_start + 1);
}

static void fault_apply(flit_t *f, const flit_t *previous) {
  switch (setup.fault.kind) {
    case FaultDrop:
      memset(f, 0, sizeof *f);
      break;
    case FaultCorrupt:
      if (f->valid && !f->head) f->data ^= 1;
      break;
    case FaultDelay:
      *f = *previous;
      break;
    case FaultMisroute:
      if (f->valid && f->head) f->data ^= 1;
      break;
    default:
      break;
  }
}

static void apply_fences(const int *fenced, int *guard_fence) {
  memset(fence_in, 0, sizeof fence_in);
  memset(fence_out, 0, sizeof fence_out);
  for (int t = 0; t < Tiles; t++) guard_fence[t] = fenced[t];
  for (int r = 0; r < Tiles; r++)
    for (int d = 0; d < 4; d++) {
      int n = step(r, d);
      if (n < 0) continue;
      if (fenced[link_id(r, d)]) {
        fence_out[r][d] = 1;
        fence_in[n][(d + 2) & 3] = 1;
      }
      if (fenced[RouterBase + r]) {
        fence_in[n][(d + 2) & 3] = 1;
        fence_out[n][(d + 2) & 3] = 1;
        guard_fence[r] = 1;
      }
    }
}

// the fence vector changed: ports, guardians and the fault field follow it
static void fences_changed(int *guard_fence) {
  apply_fences(diag.fenced, guard_fence);
  for (int t = 0; t < Tiles; t++)
    if (guard_fence[t]) tiles[t].cut = 1;
  fault_field = 0;
  for (int r = 0; r < Resources; r++)
    if (diag.fenced[r]) fault_field |= setup.fault_code[r];
}

// messages from the NI

static uint64_t head_word(const msg_t *msg, int cycle, int mode) {
  return (uint64_t)msg->route | (uint64_t)msg->src << 26 | (uint64_t)msg->dst << 30 |
         (uint64_t)msg->port << 34 | ((uint64_t)cycle & 0xFF) << 39 | (uint64_t)mode << 47 |
         (uint64_t)msg->words << 50 | (uint64_t)msg->kind << 54 | (uint64_t)msg->hops << 57 |
         (uint64_t)msg->copy << 62;
}

// the previous cycle's results as decided so far
static void build_report(int t, int cycle, int tick, uint64_t *words) {
  const mon_t *mon = &tiles[t].mon[(cycle + 1) & 1];
  memset(words, 0, sizeof(uint64_t) * 8);
  words[0] = rule_check ? 0 : (uint64_t)stim_event_level(t, cycle, tick);
  if (cycle > 0 && cycles_out[cycle - 1].stopped[t]) words[0] |= 1ull << StoppedBit;
  if (mon->cycle != cycle - 1) return;
  int records = mon->failures < ReportRecords ? mon->failures : ReportRecords;
  int overflow = mon->failures - records;
  if (overflow > 255) overflow = 255;
  words[0] |= (uint64_t)overflow << 8 | (uint64_t)records << 16;
  words[1] = mon->good.bits[0];
  words[2] = mon->good.bits[1] & 0xFFFF;
  for (int i = 0; i < records; i++) set_bits(words, RecordLsb + RecordBits * i, RecordBits, mon->records[i]);
}

// copies reaching the manager on one tick, taken A's port first and on one port the internal copy first
typedef struct {
  int order;
  int src;
  int how;
  uint64_t words[8];
} intake_t;

enum { MaxIntake = 8 };
static intake_t intake[MaxIntake];
static int intake_count;

static void offer_report(int src, const uint64_t *words, int port, int internal) {
  if (intake_count == MaxIntake) return;
  intake_t *item = &intake[intake_count++];
  item->order = 2 * port + !internal;
  item->src = src;
  item->how = internal ? 3 : port + 1;
  memcpy(item->words, words, sizeof item->words);
}

static void take_reports(int cycle, int *events_or) {
  for (int order = 0; order < 4; order++)
    for (int k = 0; k < intake_count; k++) {
      if (intake[k].order != order) continue;
      int events = diag_take(&diag, intake[k].src, intake[k].words);
      if (events < 0) continue;
      *events_or |= events;
      cycles_out[cycle].report_taken[intake[k].src] = intake[k].how;
    }
  intake_count = 0;
}

static void fire(int t, int index, int64_t g, int cycle, int tick) {
  tile_t *tile = &tiles[t];
  const msg_t *msg = &tables[tile->mode].msgs[index];
  uint64_t words[MaxWords];
  memset(words, 0, sizeof words);
  switch (msg->kind) {
    case KindData:
      memcpy(words, setup.tx_words[t][msg->port], sizeof words);
      break;
    case KindSync:
      words[0] = (uint64_t)(setup.epoch + g);
      words[1] = (uint64_t)cycle << 20 | (uint64_t)tick;
      break;
    case KindProbe:
      words[0] = (uint64_t)(setup.epoch + g);
      break;
    case KindReport:
      if (!tile->reported) {
        tile->reported = 1;
        build_report(t, cycle, tick, cycles_out[cycle].report[t]);
        if ((t == MgrA || t == MgrB) && tick < eval_tick) offer_report(t, cycles_out[cycle].report[t], t == MgrB, 1);
      }
      memcpy(words, cycles_out[cycle].report[t], sizeof words);
      cycles_out[cycle].report_copy[t][msg->dst == MgrB] = 0;
      break;
    default:
      words[0] = cycles_out[cycle].decision;
      break;
  }
  uint64_t head = head_word(msg, cycle, tile->mode);
  for (int k = 0; k < setup.foreign_count; k++) {
    const foreign_t *foreign = &setup.foreign[k];
    if (foreign->tile != t || foreign->cycle != cycle || foreign->instant != tick || msg->words < 2) continue;
    head &= ~(0x1Full << 34 | 7ull << 54 | 1ull << StartupBit);
    head |= 16ull << 34 | (uint64_t)KindSync << 54 | (uint64_t)foreign->startup << StartupBit;
    words[0] = foreign->words[0];
    words[1] = foreign->words[1];
  }
  uLong crc = crc_word(crc32(0L, Z_NULL, 0), head & ~0x3FFFFFFull);
  for (int w = 0; w < msg->words; w++) crc = crc_word(crc, words[w]);
  int tag = (cycle * Modes + tile->mode) * 65536 + index + 1;
  memset(tile->out, 0, sizeof tile->out);
  tile->flits = msg->words + 2;
  for (int f = 0; f < tile->flits; f++) {
    flit_t *flit = &tile->out[f];
    flit->valid = 1;
    flit->head = f == 0;
    flit->tail = f == tile->flits - 1;
    flit->data = f == 0 ? head : flit->tail ? (uint64_t)(uint32_t)crc : words[f - 1];
    flit->tag = tag;
  }
  tile->sending = 1;
  tile->fire = g;
}

static const msg_t *tag_msg(int tag, int *cycle) {
  if (tag <= 0) return NULL;
  int index = (tag - 1) % 65536;
  int mode = (tag - 1) / 65536 % Modes;
  *cycle = (tag - 1) / 65536 / Modes;
  if (index >= tables[mode].count) return NULL;
  return &tables[mode].msgs[index];
}

// guardian: one register, windows of the tile's mode, cut-off after consecutive violation cycles
static flit_t guard_tick(int t, const flit_t *in, int tick) {
  tile_t *tile = &tiles[t];
  flit_t out;
  memset(&out, 0, sizeof out);
  int silenced = tile->cut || tile->fail_silent;
  int violated = 0;
  if (in->valid) {
    int pass = !silenced && window_open(t, tile->mode < 0 ? 0 : tile->mode, tick) &&
               (in->head || tile->guard == GuardPass);
    if (pass) {
      out = *in;
      tile->guard = in->tail ? GuardIdle : GuardPass;
    } else {
      if (tile->guard == GuardPass) {
        out.valid = 1;
        out.tail = 1;
        out.poison = 1;
        out.tag = in->tag;
      }
      tile->guard = in->tail ? GuardIdle : GuardDrop;
      violated = !silenced;
    }
  } else {
    tile->guard = GuardIdle;
  }
  if (tick == 0) {
    tile->run = tile->cycle_violation ? (tile->run < 15 ? tile->run + 1 : 15) : 0;
    tile->cycle_violation = 0;
  }
  if (violated) {
    if (tile->run + 1 >= GuardLimit) tile->cut = 1;
    tile->cycle_violation = 1;
  }
  return out;
}

// router: two ticks per router, lower input port wins, truncated packets closed with a poisoned tail
static void router_tick(int r, const flit_t *in, flit_t *out) {
  int want[Ports];
  flit_t forward[Ports];
  int closing[Ports];
  int refused = 0;
  memset(closing, 0, sizeof closing);
  for (int p = 0; p < Ports; p++) {
    input_t *state = &inputs[r][p];
    const flit_t *f = &in[p];
    want[p] = -1;
    if (!f->valid) {
      if (state->open) closing[state->out] = 1;
      state->open = 0;
      state->drop = 0;
      continue;
    }
    if (f->head) {
      if (state->open) closing[state->out] = 1;
      state->open = 0;
      state->drop = 0;
      int code = (int)(f->data & 3);
      uint64_t route = f->data & 0x3FFFFFF;
      int dir = p == PortLocal ? code : code == 3 ? PortLocal : turn((p + 2) & 3, code);
      if (dir != PortLocal && (step(r, dir) < 0 || (route >> 2) == 0)) {
        route_errors++;
        refused = 1;
        state->drop = !f->tail;
        continue;
      }
      want[p] = dir;
      forward[p] = *f;
      forward[p].data = (f->data & ~0x3FFFFFFull) | route >> 2;
      continue;
    }
    if (state->drop) {
      if (f->tail) state->drop = 0;
      continue;
    }
    if (!state->open) continue;
    want[p] = state->out;
    forward[p] = *f;
  }
  for (int o = 0; o < Ports; o++) {
    int winner = -1;
    for (int p = 0; p < Ports; p++) {
      if (want[p] != o) continue;
      if (winner < 0) {
        winner = p;
        continue;
      }
      collisions++;
      inputs[r][p].open = 0;
      inputs[r][p].drop = !forward[p].tail;
    }
    memset(&out[o], 0, sizeof out[o]);
    if (winner >= 0) {
      input_t *state = &inputs[r][winner];
      state->open = !forward[winner].tail;
      state->out = o;
      if (!fence_out[r][o]) out[o] = forward[winner];
    } else if (closing[o] && !fence_out[r][o]) {
      out[o].valid = 1;
      out[o].tail = 1;
      out[o].poison = 1;
    }
  }
  if (refused) route_error_ticks[r]++;
}

// ejector: checks a TT message as it arrives, publishes or ends it four ticks after its last flit
static void eject_close(int t, int64_t g, int crc_ok) {
  tile_t *tile = &tiles[t];
  end_t *end = &tile->ends[(g + EjectDelay) % EndSlots];
  end->valid = 1;
  end->crc_ok = crc_ok;
  end->dst_ok = (int)(tile->ej_head >> 30 & 15) == t;
  end->head = tile->ej_head;
  memcpy(end->words, tile->ej_words, sizeof end->words);
  end->tag = tile->ej_tag;
  end->slot = tile->ej_slot;
  end->match = tile->ej_match;
  tile->ej_open = 0;
}

// a head for this tile takes the first unclaimed expectation with its source and port whose head window holds it
static void claim(int t, uint64_t head, int64_t g) {
  tile_t *tile = &tiles[t];
  int cycle = (int)(g / cycle_len);
  int slot = cycle & 1;
  mon_t *mon = &tile->mon[slot];
  tile->ej_slot = slot;
  tile->ej_match = -1;
  if (mon->cycle != cycle || !mon->checking) return;
  int tick = (int)(g % cycle_len);
  int src = (int)(head >> 26 & 15);
  int port = (int)(head >> 34 & 31);
  int kind = (int)(head >> 54 & 7);
  int copy = (int)(head >> 62 & 1);
  if ((int)(head >> 30 & 15) != t) return;
  if (kind == KindSync && src != TimeMaster) return;
  const table_t *table = &tables[mon->mode];
  for (int k = 0; k < table->rx_count[t]; k++) {
    const msg_t *msg = &table->msgs[table->rx[t][k]];
    int expected = msg->delivery - msg->words - HeadToPublish;
    if (mon->claimed[k] || msg->src != src || msg->port != port) continue;
    if (msg->paired && msg->copy != copy) continue;
    if (tick < expected - HeadWindow || tick > expected + HeadWindow) continue;
    mon->claimed[k] = 1;
    tile->ej_match = k;
    return;
  }
}

static void eject_tick(int t, const flit_t *f, int64_t g) {
  tile_t *tile = &tiles[t];
  if (!f->valid) {
    if (tile->ej_open) eject_close(t, g, 0);
    return;
  }
  if (f->head) {
    if (tile->ej_open) eject_close(t, g, 0);
    tile->ej_open = 1;
    tile->ej_head = f->data;
    tile->ej_count = 0;
    tile->ej_bad = 0;
    tile->ej_tag = f->tag;
    memset(tile->ej_words, 0, sizeof tile->ej_words);
    tile->ej_crc = crc_word(crc32(0L, Z_NULL, 0), f->data & ~0x3FFFFFFull);
    claim(t, f->data, g);
    return;
  }
  if (!tile->ej_open) return;
  if (f->poison) {
    eject_close(t, g, 0);
    return;
  }
  if (f->tail) {
    int words = (int)(tile->ej_head >> 50 & 15);
    int ok = !tile->ej_bad && tile->ej_count == words && (f->data >> 32) == 0 &&
             (uint32_t)f->data == (uint32_t)tile->ej_crc;
    eject_close(t, g, ok);
    return;
  }
  if (tile->ej_count < MaxWords)
    tile->ej_words[tile->ej_count] = f->data;
  else
    tile->ej_bad = 1;
  tile->ej_count++;
  tile->ej_crc = crc_word(tile->ej_crc, f->data);
}

// monitor results: one per tick, an arrival's two ticks after its end, omissions on the ticks left free

static void record_result(int t, int slot, int result, int src, uint32_t route, const resset_t *path) {
  mon_t *mon = &tiles[t].mon[slot];
  mon->count[result]++;
  if (result == ResultGood) {
    mon->good.bits[0] |= path->bits[0];
    mon->good.bits[1] |= path->bits[1];
    return;
  }
  if (mon->failures < ReportRecords)
    mon->records[mon->failures] = (route & 0xFFFFFF) << 6 | (uint32_t)src << 2 | (uint32_t)(result - 1);
  mon->failures++;
}

// a pair counts in SINGLE_COPY when its later result is decided and exactly one copy was good, so the message
// was published from that copy alone
static void result_done(int t, int slot, int k, int result) {
  mon_t *mon = &tiles[t].mon[slot];
  if (k < 0 || mon->cycle < 0) return;
  const table_t *table = &tables[mon->mode];
  const msg_t *msg = &table->msgs[table->rx[t][k]];
  mon->done[k] = result == ResultGood ? 2 : 1;
  if (!msg->paired) return;
  int other = table->rx_pos[msg->partner];
  if (mon->done[other] && (mon->done[k] == 2) + (mon->done[other] == 2) == 1) single_copy[t]++;
}

// -1 while the monitor checks nothing
static int classify(int t, const end_t *end, int64_t g) {
  tile_t *tile = &tiles[t];
  const mon_t *mon = &tile->mon[end->slot];
  if (!mon->checking || mon->cycle < 0) return -1;
  int tick = (int)(g - (int64_t)mon->cycle * cycle_len);
  pending_t *p = &tile->pending[(g + ResultLag) % PendingSlots];
  memset(p, 0, sizeof *p);
  p->valid = 1;
  p->slot = end->slot;
  p->src = (int)(end->head >> 26 & 15);
  p->match = end->match;
  int seq = (int)(end->head >> 39 & 0xFF);
  int mode = (int)(end->head >> 47 & 7);
  if (end->match < 0) {
    p->result = ResultMisroute;
    return p->result;
  }
  const msg_t *msg = &tables[mon->mode].msgs[tables[mon->mode].rx[t][end->match]];
  p->route = msg->route;
  p->path = msg->path;
  if (!end->crc_ok)
    p->result = ResultCorruption;
  else if (mode != mon->mode)
    p->result = ResultMisroute;
  else if (tick != msg->delivery || seq != (mon->cycle & 0xFF))
    p->result = ResultDelay;
  else
    p->result = ResultGood;
  if (p->result == ResultGood && msg->kind != KindSync) tile->timed_ok = 1;
  return p->result;
}

static int omission(int t, int slot, int64_t g) {
  mon_t *mon = &tiles[t].mon[slot];
  if (mon->cycle < 0 || !mon->checking) return 0;
  int64_t tick = g - (int64_t)mon->cycle * cycle_len;
  if (tick < 0 || tick >= cycle_len + OmitWindow) return 0;
  const table_t *table = &tables[mon->mode];
  for (int k = 0; k < table->rx_count[t]; k++) {
    const msg_t *msg = &table->msgs[table->rx[t][k]];
    if (msg->delivery - MaxWords > tick) break;
    if (mon->claimed[k] || mon->decided[k] || tick < msg->delivery - msg->words) continue;
    mon->decided[k] = 1;
    record_result(t, slot, ResultOmission, msg->src, msg->route, &msg->path);
    result_done(t, slot, k, ResultOmission);
    return 1;
  }
  return 0;
}

static void decide(int t, int64_t g) {
  tile_t *tile = &tiles[t];
  pending_t *p = &tile->pending[g % PendingSlots];
  if (p->valid) {
    p->valid = 0;
    record_result(t, p->slot, p->result, p->src, p->route, &p->path);
    result_done(t, p->slot, p->match, p->result);
    return;
  }
  int current = (int)(g / cycle_len) & 1;
  if (!omission(t, current ^ 1, g)) omission(t, current, g);
}

// publication side of an end: time check, report and decision sinks
static void publish(int t, const end_t *end, int64_t g, int cycle, int tick) {
  tile_t *tile = &tiles[t];
  int src = (int)(end->head >> 26 & 15);
  int port = (int)(end->head >> 34 & 31);
  int kind = (int)(end->head >> 54 & 7);
  if (!end->crc_ok || !end->dst_ok) return;
  // every tile runs from cycle 0 here, so a start-up sync finds no tile armed
  int startup = (int)(end->head >> StartupBit & 1);
  if (port == 16 && kind == KindSync && src == TimeMaster && t != TimeMaster && !startup) {
    int hops = (int)(end->head >> 57 & 15);
    int words = (int)(end->head >> 50 & 15);
    int64_t delay = TxDelay + 2 * (hops + 1) + (words + 1) + RxDelay;
    int64_t offset = (int64_t)end->words[0] + delay - (setup.epoch + g);
    if (tile->resync) {
      tile->resync = 0;
      tile->time_offset = offset;
      tile->syncs_taken++;
      tile->sync_source = src;
    } else if (!tile->fail_silent && offset != tile->time_offset) {
      tile->mismatch = 1;
    }
  }
  if (port == 18 && kind == KindReport && (t == MgrA || t == MgrB)) {
    int side = t == MgrB;
    cycles_out[cycle].report_copy[src][side] = tick < eval_tick ? 1 : 2;
    if (tick < eval_tick) offer_report(src, end->words, side, 0);
  }
  if (port == 19 && kind == KindDecision) {
    int copy_mode = (int)(end->words[0] >> 44 & 7);
    int limit = tile->stopped ? mode_info[copy_mode].branch : mode_info[tile->mode].branch;
    if (limit >= 0 && tick < limit && tile->copies < MaxCopies) {
      tile->copy_words[tile->copies++] = end->words[0];
      cycles_out[cycle].decision_copy[t][src == MgrB] = 1;
    }
  }
}

// data messages into RX buffers; a copy of a pair needs class good and an unpublished partner
static void publish_data(int t, const end_t *end, int cycle, int tick, int result) {
  int port = (int)(end->head >> 34 & 31);
  int kind = (int)(end->head >> 54 & 7);
  if (kind != KindData || port > 15 || !end->crc_ok || !end->dst_ok) return;
  int paired = 0;
  if (result >= 0) {
    if (result != ResultGood && result != ResultDelay) return;
    mon_t *mon = &tiles[t].mon[end->slot];
    const table_t *table = &tables[mon->mode];
    const msg_t *msg = &table->msgs[table->rx[t][end->match]];
    if (msg->paired) {
      paired = 1;
      if (result != ResultGood || mon->published[table->rx_pos[msg->partner]]) return;
    }
    mon->published[end->match] = 1;
  }
  cycle_t *out = &cycles_out[cycle];
  int n = out->published[t][port]++;
  if (n < 2) {
    out->publication[t][port][n][0] = tick;
    out->publication[t][port][n][1] = (int)(end->head >> 62 & 1);
    out->publication[t][port][n][2] = paired;
  }
}

// cycle boundaries

// a monitor slot's results become the outputs of its cycle once nothing more can be decided
static void mon_finish(int t, int slot) {
  mon_t *mon = &tiles[t].mon[slot];
  if (mon->cycle < 0 || mon->finished) return;
  cycle_t *out = &cycles_out[mon->cycle];
  memcpy(out->count[t], mon->count, sizeof mon->count);
  out->records[t] = mon->failures < ReportRecords ? mon->failures : ReportRecords;
  out->overflow[t] = mon->failures - out->records[t] > 255 ? 255 : mon->failures - out->records[t];
  memcpy(out->record[t], mon->records, sizeof mon->records);
  if (mon->failures && (detect_cycle < 0 || mon->cycle < detect_cycle)) detect_cycle = mon->cycle;
  mon->finished = 1;
}

static void mon_open(int t, int cycle, int mode, int checking, int max_rx) {
  mon_t *mon = &tiles[t].mon[cycle & 1];
  mon_finish(t, cycle & 1);
  unsigned char *claimed = mon->claimed;
  unsigned char *decided = mon->decided;
  unsigned char *published = mon->published;
  unsigned char *done = mon->done;
  memset(mon, 0, sizeof *mon);
  mon->claimed = claimed;
  mon->decided = decided;
  mon->published = published;
  mon->done = done;
  memset(mon->claimed, 0, (size_t)max_rx);
  memset(mon->decided, 0, (size_t)max_rx);
  memset(mon->published, 0, (size_t)max_rx);
  memset(mon->done, 0, (size_t)max_rx);
  mon->cycle = cycle;
  mon->mode = mode;
  mon->checking = checking;
}

static void begin_cycle(int cycle, int net_mode, int max_rx) {
  cycle_t *out = &cycles_out[cycle];
  memset(out, 0, sizeof *out);
  out->mode = net_mode;
  for (int t = 0; t < Tiles; t++) {
    tile_t *tile = &tiles[t];
    if (cycle == 0) {
      tile->mode = start_mode;
      tile->stopped = 0;
    } else {
      tile->stopped = tile->next_mode < 0;
      tile->mode = tile->stopped ? -1 : tile->next_mode;
    }
    if (tile->lose_time) tile->fail_silent = 1;
    tile->tx_next = 0;
    tile->reported = 0;
    mon_open(t, cycle, tile->mode, !tile->stopped, max_rx);
    tile->mismatch = 0;
    tile->timed_ok = 0;
    tile->copies = 0;
    out->tile_mode[t] = tile->mode;
    out->stopped[t] = tile->stopped;
    out->fail_silent[t] = tile->fail_silent;
    out->report_taken[t] = 0;
    for (int side = 0; side < 2; side++) {
      out->report_copy[t][side] = -1;
      out->decision_copy[t][side] = -1;
    }
  }
  for (int t = 0; t < Tiles; t++)
    for (int side = 0; side < 2; side++)
      if (mode_info[net_mode].decision_from[side][t]) out->decision_copy[t][side] = 0;
}

static int end_cycle(int cycle, int net_mode, int context) {
  cycle_t *out = &cycles_out[cycle];
  int has_decisions = mode_info[net_mode].first_decision >= 0;
  int next_net = ppn_model_next_mode(net_mode, has_decisions ? context : 0);
  for (int t = 0; t < Tiles; t++) {
    tile_t *tile = &tiles[t];
    if (t != TimeMaster && !tile->fail_silent && tile->mismatch && !tile->timed_ok) tile->lose_time = 1;
    if (has_decisions)
      tile->next_mode = agree_next(tile->stopped, tile->mode, tile->copies, tile->copy_words, cycle);
    else
      tile->next_mode = tile->stopped ? -1 : ppn_model_next_mode(tile->mode, 0);
    out->cut[t] = tile->cut;
  }
  for (int r = 0; r < Resources; r++) {
    out->s[r] = diag.s[r];
    out->fenced[r] = diag.fenced[r];
  }
  return next_net;
}

int ppn_model_sim_run(int cycles) {
  cycles_done = 0;
  detect_cycle = -1;
  local_cycle = -1;
  if (ppn_model_cycle_len() <= 0 || cycles < 1 || cycles > MaxCycles) return -1;
  cycle_len = ppn_model_cycle_len();
  eval_tick = ppn_model_eval_tick();
  int max_rx = build_tables();
  free(cycles_out);
  cycles_out = (cycle_t *)calloc((size_t)cycles, sizeof(cycle_t));

  for (int t = 0; t < Tiles; t++) {
    for (int slot = 0; slot < 2; slot++) {
      free(tiles[t].mon[slot].claimed);
      free(tiles[t].mon[slot].decided);
      free(tiles[t].mon[slot].published);
      free(tiles[t].mon[slot].done);
    }
    memset(&tiles[t], 0, sizeof tiles[t]);
    tiles[t].sync_source = -1;
    for (int slot = 0; slot < 2; slot++) {
      tiles[t].mon[slot].cycle = -1;
      tiles[t].mon[slot].claimed = (unsigned char *)calloc((size_t)max_rx, 1);
      tiles[t].mon[slot].decided = (unsigned char *)calloc((size_t)max_rx, 1);
      tiles[t].mon[slot].published = (unsigned char *)calloc((size_t)max_rx, 1);
      tiles[t].mon[slot].done = (unsigned char *)calloc((size_t)max_rx, 1);
    }
  }
  memset(inputs, 0, sizeof inputs);
  memset(scheduled, 0, sizeof scheduled);
  memset(out_prev, 0, sizeof out_prev);
  memset(fence_in, 0, sizeof fence_in);
  memset(fence_out, 0, sizeof fence_out);
  diag_init(&diag, setup.weight, setup.decay, setup.threshold, setup.margin);
  collisions = 0;
  route_errors = 0;
  memset(single_copy, 0, sizeof single_copy);
  memset(route_error_ticks, 0, sizeof route_error_ticks);
  fence_count = 0;
  fault_field = 0;
  intake_count = 0;
  log_count = 0;
  memset(last_group, 0, sizeof last_group);

  fault_site_tile = -1;
  fault_site_router = -1;
  fault_link_tile = -1;
  fault_link_dir = -1;
  if (setup.fault.kind != FaultNone) {
    if (setup.fault.site < RouterBase)
      fault_site_tile = setup.fault.site;
    else if (setup.fault.site < LinkBase)
      fault_site_router = setup.fault.site - RouterBase;
    else
      fault_link_tile = link_from(setup.fault.site, &fault_link_dir);
  }
  fault_start = (int64_t)setup.fault.cycle * cycle_len + setup.fault.tick;
  fault_end = (int64_t)setup.fault.end_cycle * cycle_len + setup.fault.end_tick;

  int net_mode = start_mode;
  int context = 0;
  int events_or = 0;
  int guard_fence[Tiles];
  memset(guard_fence, 0, sizeof guard_fence);
  int64_t total = (int64_t)cycles * cycle_len;
  if (rule_check && tick_limit < total) total = tick_limit;
  for (int64_t g = 0; g < total; g++) {
    int cycle = (int)(g / cycle_len);
    int tick = (int)(g % cycle_len);
    int active = fault_active(g);
    if (tick == 0) {
      begin_cycle(cycle, net_mode, max_rx);
      if (cycle > 0) diag_boundary(&diag);
      events_or = 0;
      context = 0;
    }

    // recovery registers a fence one tick after the result
    while (fence_count && fence_tick[0] == g) {
      diag.fenced[fence_res[0]] = 1;
      fences_changed(guard_fence);
      fence_count--;
      memmove(fence_tick, fence_tick + 1, sizeof(int64_t) * (size_t)fence_count);
      memmove(fence_res, fence_res + 1, sizeof(int) * (size_t)fence_count);
    }

    // firmware writes
    for (int k = 0; k < setup.action_count; k++) {
      const action_t *action = &setup.actions[k];
      int64_t done = (int64_t)action->cycle * cycle_len + action->tick;
      int res = action->target;
      if (action->action == ActionGuardClear) {
        if (g != done + GuardClearLag) continue;
        tiles[res].cut = guard_fence[res];
        continue;
      }
      if (action->action == ActionResync) {
        if (g == done + CtlLatency && res != TimeMaster) tiles[res].resync = 1;
        continue;
      }
      if (g != done + ActionLag) continue;
      if (action->action == ActionFenceClear) {
        if (diag_lift(&diag, res)) fences_changed(guard_fence);
      } else if (fence_refused(diag.fenced, res)) {
        log_add(LogRefused, res, cycle);
      } else {
        diag.fenced[res] = 1;
        log_add(LogManual, res, cycle);
        fences_changed(guard_fence);
      }
    }

    // manager: context on the first decision slot, internal copies to both attachments
    if (tick == mode_info[net_mode].first_decision) {
      context = events_or | fault_field;
      cycles_out[cycle].context = context;
      cycles_out[cycle].decision = decision_word(cycle, net_mode, context);
      for (int side = 0; side < 2; side++) {
        tile_t *tile = &tiles[side ? MgrB : MgrA];
        if (tile->copies < MaxCopies) tile->copy_words[tile->copies++] = cycles_out[cycle].decision;
        cycles_out[cycle].decision_copy[side ? MgrB : MgrA][side] = 1;
      }
    }

    // injection and guardian
    flit_t local_in[Tiles];
    for (int t = 0; t < Tiles; t++) {
      tile_t *tile = &tiles[t];
      local_in[t] = tile->guard_out;
      flit_t raw;
      memset(&raw, 0, sizeof raw);
      if (tile->sending) {
        int64_t index = g - tile->fire - 1;
        if (index >= 0 && index < tile->flits) raw = tile->out[index];
        if (index >= tile->flits - 1) tile->sending = 0;
      }
      if (!tile->stopped) {
        const table_t *table = &tables[tile->mode];
        while (tile->tx_next < table->tx_count[t] &&
               table->msgs[table->tx[t][tile->tx_next]].instant <= tick) {
          if (table->msgs[table->tx[t][tile->tx_next]].instant == tick)
            fire(t, table->tx[t][tile->tx_next], g, cycle, tick);
          tile->tx_next++;
        }
      }
      flit_t presented = raw;
      if (active && (t == fault_site_tile || (t == fault_site_router && setup.fault.kind == FaultMisroute)))
        fault_apply(&presented, &tile->ni_prev);
      tile->ni_prev = raw;
      tile->guard_out = guard_tick(t, &presented, tick);
    }

    // router outputs on this tick, with output faults
    flit_t out_now[Tiles][Ports];
    for (int r = 0; r < Tiles; r++)
      for (int p = 0; p < Ports; p++) {
        flit_t raw = scheduled[g % 3][r][p];
        flit_t net = raw;
        int router_hit = r == fault_site_router && setup.fault.kind != FaultMisroute;
        int link_hit = r == fault_link_tile && p == fault_link_dir;
        if (active && (router_hit || link_hit)) fault_apply(&net, &out_prev[r][p]);
        out_prev[r][p] = raw;
        if (p == PortLocal && net.valid) {
          int tag_cycle;
          const msg_t *msg = tag_msg(net.tag, &tag_cycle);
          int lost = msg && msg->kind == KindDecision && stim_lost(r, tag_cycle, msg->src == MgrB);
          if (msg && msg->dst == r && !rule_check && (lost || stim_dropped(r, tag_cycle, msg->src, msg->port)))
            memset(&net, 0, sizeof net);
        }
        out_now[r][p] = net;
      }

    // router inputs and the decisions for tick + 2
    for (int r = 0; r < Tiles; r++) {
      flit_t in[Ports];
      for (int p = 0; p < 4; p++) {
        int n = step(r, p);
        memset(&in[p], 0, sizeof in[p]);
        if (n < 0 || fence_in[r][p]) continue;
        in[p] = out_now[n][(p + 2) & 3];
        if (active && r == fault_site_router && setup.fault.kind == FaultMisroute) fault_apply(&in[p], &in[p]);
      }
      in[PortLocal] = local_in[r];
      router_tick(r, in, scheduled[(g + 2) % 3][r]);
    }

    // ejectors, ends, monitors
    for (int t = 0; t < Tiles; t++) {
      eject_tick(t, &out_now[t][PortLocal], g);
      end_t *end = &tiles[t].ends[g % EndSlots];
      if (end->valid) {
        end->valid = 0;
        publish(t, end, g, cycle, tick);
        publish_data(t, end, cycle, tick, classify(t, end, g));
      }
      decide(t, g);
    }
    take_reports(cycle, &events_or);

    // diagnosis evaluation and the recovery action it leads to
    if (tick == eval_tick) {
      cycle_t *out = &cycles_out[cycle];
      int kind = diag_evaluate(&diag);
      out->eval_kind = kind;
      out->eval_count = diag.count;
      memcpy(out->eval_ids, diag.ids, sizeof diag.ids);
      out->eval_class = diag.named_class;
      out->eval_held = diag.was_held;
      if (kind != EvalNone && local_cycle < 0) local_cycle = cycle;
      int log_cycle = (int)((g + DiagEvalTicks + 1) / cycle_len);
      if (kind == EvalNamed) {
        if (fence_refused(diag.fenced, diag.ids[0])) {
          out->eval_fence = FenceRefused;
          log_add(LogRefused, diag.ids[0], log_cycle);
        } else {
          out->eval_fence = FenceApplied;
          log_add(diag.named_class, diag.ids[0], log_cycle);
          if (fence_count < MaxPending) {
            fence_tick[fence_count] = g + DiagEvalTicks + 1;
            fence_res[fence_count] = diag.ids[0];
            fence_count++;
          }
        }
      }
      if (kind == EvalGroup) {
        // a group is new when its member set differs, whatever the rank order
        int group[4] = {diag.count, diag.ids[0], diag.ids[1], diag.ids[2]};
        for (int i = 1; i < diag.count; i++)
          for (int k = i + 1; k <= diag.count; k++)
            if (group[k] < group[i]) {
              int swap = group[i];
              group[i] = group[k];
              group[k] = swap;
            }
        if (memcmp(group, last_group, sizeof group)) {
          for (int k = 0; k < diag.count; k++) log_add(LogGroup, diag.ids[k], log_cycle);
          memcpy(last_group, group, sizeof group);
        }
      }
    }

    if (tick == cycle_len - 1) {
      net_mode = end_cycle(cycle, net_mode, context);
      cycles_done = cycle + 1;
    }
  }
  for (int t = 0; t < Tiles; t++) {
    mon_finish(t, 0);
    mon_finish(t, 1);
  }
  return 0;
}

// results

static const cycle_t *cycle_at(int cycle) {
  return cycle >= 0 && cycle < cycles_done ? &cycles_out[cycle] : NULL;
}

int ppn_model_sim_detect_cycle(void) { return detect_cycle; }

int ppn_model_sim_local_cycle(void) { return local_cycle; }

int ppn_model_sim_eval(int cycle, int field) {
  const cycle_t *out = cycle_at(cycle);
  if (!out) return -1;
  switch (field) {
    case 0: return out->eval_kind;
    case 1: return out->eval_count;
    case 2: return out->eval_ids[0];
    case 3: return out->eval_ids[1];
    case 4: return out->eval_ids[2];
    case 5: return out->eval_class;
    case 6: return out->eval_fence;
    case 7: return out->eval_held;
    default: return -1;
  }
}

int ppn_model_sim_results(int cycle, int tile, int result) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || tile < 0 || tile >= Tiles || result < 0 || result >= Results) return -1;
  return out->count[tile][result];
}

int ppn_model_sim_record(int cycle, int tile, int idx) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || tile < 0 || tile >= Tiles || idx < 0 || idx >= ReportRecords) return -1;
  return idx < out->records[tile] ? (int)out->record[tile][idx] : 0;
}

int ppn_model_sim_record_count(int cycle, int tile) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || tile < 0 || tile >= Tiles) return -1;
  return out->records[tile];
}

int ppn_model_sim_overflow(int cycle, int tile) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || tile < 0 || tile >= Tiles) return -1;
  return out->overflow[tile];
}

long long ppn_model_sim_report(int cycle, int tile, int word) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || tile < 0 || tile >= Tiles || word < 0 || word >= 8) return 0;
  return (long long)out->report[tile][word];
}

int ppn_model_sim_report_copy(int cycle, int tile, int side) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || tile < 0 || tile >= Tiles || side < 0 || side > 1) return -2;
  return out->report_copy[tile][side];
}

int ppn_model_sim_report_taken(int cycle, int tile) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || tile < 0 || tile >= Tiles) return -1;
  return out->report_taken[tile];
}

int ppn_model_sim_decision_copy(int cycle, int tile, int side) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || tile < 0 || tile >= Tiles || side < 0 || side > 1) return -2;
  return out->decision_copy[tile][side];
}

int ppn_model_sim_tile(int cycle, int tile, int field) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || tile < 0 || tile >= Tiles) return -2;
  switch (field) {
    case 0: return out->tile_mode[tile];
    case 1: return out->stopped[tile];
    case 2: return out->cut[tile];
    case 3: return out->fail_silent[tile];
    default: return -2;
  }
}

int ppn_model_sim_mode(int cycle) {
  const cycle_t *out = cycle_at(cycle);
  return out ? out->mode : -1;
}

int ppn_model_sim_context(int cycle) {
  const cycle_t *out = cycle_at(cycle);
  return out ? out->context : -1;
}

int ppn_model_sim_suspicion(int cycle, int res) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || res < 0 || res >= Resources) return -1;
  return out->s[res];
}

int ppn_model_sim_fenced(int cycle, int res) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || res < 0 || res >= Resources) return -1;
  return out->fenced[res];
}

int ppn_model_sim_log_count(void) { return log_count; }

int ppn_model_sim_log(int idx, int field) {
  if (idx < 0 || idx >= log_count) return -1;
  switch (field) {
    case 0: return log_entries[idx].cls;
    case 1: return log_entries[idx].res;
    case 2: return log_entries[idx].cycle;
    default: return -1;
  }
}

// ticks with a refused head at one router, as ROUTE_ERRORS counts them
int ppn_model_sim_route_errors(int tile) {
  if (tile < 0 || tile >= Tiles) return -1;
  return route_error_ticks[tile];
}

int ppn_model_sim_counter(int which) {
  switch (which) {
    case 0: return collisions;
    case 1: return route_errors;
    default: return -1;
  }
}

// a tile's time after the run: its offset from the master's, and the syncs its resyncs took
int ppn_model_sim_time(int tile, int field) {
  if (tile < 0 || tile >= Tiles) return -1;
  switch (field) {
    case 0:
      return (int)tiles[tile].time_offset;
    case 1:
      return tiles[tile].syncs_taken;
    case 2:
      return tiles[tile].sync_source;
    default:
      return -1;
  }
}

int ppn_model_sim_publish(int cycle, int tile, int port, int field) {
  const cycle_t *out = cycle_at(cycle);
  if (!out || tile < 0 || tile >= Tiles || port < 0 || port > 15 || field < 0 || field > 6) return -1;
  int count = out->published[tile][port];
  if (field == 0) return count;
  int n = (field - 1) / 3;
  return n < count ? out->publication[tile][port][n][(field - 1) % 3] : -1;
}

int ppn_model_sim_single_copy(int tile) {
  if (tile < 0 || tile >= Tiles) return -1;
  return single_copy[tile];
}

// source rule 13: every permanent fault of the fault model at a resource between the end routers of a pair,
// from tick 0 of one cycle of the mode on an empty mesh; 1 with the first pair that loses both copies
int stim_rule13(int mode, const uint64_t *only, int *pair, int *kind, int *site) {
  if (ppn_model_cycle_len() <= 0 || mode < 0 || mode >= Modes) return 0;
  int count = ppn_model_msg_count(mode);
  resset_t *inner = (resset_t *)calloc((size_t)count + 1, sizeof(resset_t));
  resset_t all;
  memset(&all, 0, sizeof all);
  int pairs = 0;
  for (int k = 0; k < count; k++) {
    if (!ppn_model_msg(mode, k, 9)) continue;
    int src = ppn_model_msg(mode, k, 0);
    int dst = ppn_model_msg(mode, k, 1);
    path_of(src, (uint32_t)(ppn_model_head(mode, k, 0) & 0x3FFFFFF), &inner[k]);
    for (int r = 0; r < RouterBase; r++) inner[k].bits[0] &= ~(1ull << r);
    inner[k].bits[0] &= ~(1ull << (RouterBase + src) | 1ull << (RouterBase + dst));
    all.bits[0] |= inner[k].bits[0];
    all.bits[1] |= inner[k].bits[1];
    pairs++;
  }
  if (only) {
    all.bits[0] &= only[0];
    all.bits[1] &= only[1];
  }

  // nothing after the last copy's publish tick can change a pair's outcome
  tick_limit = 0;
  for (int k = 0; k < count; k++) {
    int end = ppn_model_msg(mode, k, 5) + 1;
    if (ppn_model_msg(mode, k, 9) && end > tick_limit) tick_limit = end;
  }
  int lost = 0;
  if (pairs) {
    setup_t saved = setup;
    ppn_model_sim_clear();
    start_mode = mode;
    rule_check = 1;
    for (int res = 0; res < Resources && !lost; res++) {
      if (!set_has(&all, res)) continue;
      for (int f = FaultDrop; f <= FaultMisroute && !lost; f++) {
        ppn_model_sim_fault(f, res, 0, 0, 1);
        ppn_model_sim_run(1);
        const table_t *table = &tables[mode];
        for (int k = 0; k < count && !lost; k++) {
          const msg_t *a = &table->msgs[k];
          if (!a->paired || a->copy) continue;
          if (!set_has(&inner[k], res) && !set_has(&inner[a->partner], res)) continue;
          const mon_t *mon = &tiles[a->dst].mon[0];
          if (mon->published[table->rx_pos[k]] || mon->published[table->rx_pos[a->partner]]) continue;
          lost = 1;
          *pair = k;
          *kind = f;
          *site = res;
        }
      }
    }
    setup = saved;
    start_mode = 0;
    rule_check = 0;
    cycles_done = 0;
  }
  free(inner);
  return lost;
}
