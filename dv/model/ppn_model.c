#include "ppn_gen.h"
#include "ppn_model.h"
#include "ppn_stim.h"

#include <ctype.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

// default configuration and format constants
enum {
  MeshX = 4,
  MeshY = 4,
  Tiles = MeshX * MeshY,
  TimeMaster = 0,
  MgrTileA = 5,
  MgrTileB = 10,
  NumModes = 8,
  MaxHops = 12,
  MaxDirs = 32,
  MaxWords = 8,
  TxDelay = 3,
  RxDelay = 3,
  OmitWindow = 4,
  BranchMargin = 32,
  BranchRootTicks = 16,
  BranchEntryTicks = 4,
  MinBranchInstant = 16,
  MinCycleTicks = 64,
  MaxCycleTicks = 1 << 20,
  BankEntries = 1024,
  FirstListEntry = NumModes,
  ListEntries = BankEntries - FirstListEntry,
  GuardWindows = 1024,
  MaxWindowLength = 2047,
  MaxModeMessages = 8192,
  PortLocal = 4
};

enum { KindData, KindSync, KindProbe, KindReport, KindDecision, KindBe };
enum { EntryTx, EntryRx, EntryBranch, EntryPower };
enum { ItemMessage, ItemPower, ItemBranch };

typedef struct {
  int line;
  int mode;
  int kind;
  int src;
  int dst;
  int port;
  int words;
  int instant;
  int ndirs;
  int dirs[MaxDirs];
  int path_ok;
  int hops;
  unsigned route;
  int delivery;
  int routers[MaxHops + 1];
  int links[MaxHops];
  int tx_addr;
  int rx_addr;
  int mode_index;
  int paired;
  int copy;
  int partner;
} message_t;

typedef struct {
  int line;
  int mode;
  int tile;
  int instant;
  int op;
  int level;
  int addr;
} power_t;

typedef struct {
  int line;
  int mode;
  int instant;
  int mask;
  int match;
  int target;
  int addr[Tiles];
} branch_t;

typedef struct {
  int type;
  int index;
} item_t;

typedef struct {
  int kind;
  int instant;
  int next;
  unsigned route;
  int tile;
  int port;
  int words;
  int mask;
  int match;
  int target;
  int op;
  int level;
} slot_t;

typedef struct {
  int start;
  int length;
} window_t;

typedef struct {
  uint64_t key;
  int message;
} hop_t;

typedef struct {
  int loaded;
  char error[512];
  int best_rule;

  int cycle_len;
  int has_cycle;
  int eval_tick;
  int has_eval;
  int mode_defined[NumModes];

  message_t *messages;
  int message_count;
  int message_cap;
  power_t *powers;
  int power_count;
  int power_cap;
  branch_t *branches;
  int branch_count;
  int branch_cap;
  item_t *items;
  int item_count;
  int item_cap;

  int chain[NumModes][BankEntries];
  int chain_len[NumModes];
  int mode_messages[NumModes][MaxModeMessages];
  int parsed_in_mode[NumModes];
  int mode_message_count[NumModes];

  unsigned tx_pairs[NumModes][Tiles];
  unsigned rx_pairs[NumModes][Tiles];

  unsigned be_route[Tiles][Tiles];
  int be_line[Tiles][Tiles];

  uint64_t entry_lo[Tiles][BankEntries];
  unsigned entry_hi[Tiles][BankEntries];
  int entry_count[Tiles];

  uint32_t *windows[Tiles];
  int window_count[Tiles];
  int window_cap[Tiles];
  int guard_root[Tiles][NumModes];
} model_t;

static model_t model;
static uLong crc_state;

static const char *kind_names[] = {"tx", "sync", "probe", "report", "decision", "be"};

// growable arrays
static void *grow(void *array, int *cap, int count, size_t size) {
  if (count < *cap) return array;
  *cap = *cap ? *cap * 2 : 64;
  void *bigger = realloc(array, (size_t)*cap * size);
  if (!bigger) {
    fprintf(stderr, "ppn_model: out of memory\n");
    exit(2);
  }
  return bigger;
}

static void clear_model(void) {
  free(model.messages);
  free(model.powers);
  free(model.branches);
  free(model.items);
  for (int t = 0; t < Tiles; t++) free(model.windows[t]);
  memset(&model, 0, sizeof model);
}

// refusals keep the lowest rule number and its first reason
static void refuse(int rule, int line, const char *format, ...) {
  if (model.best_rule && rule >= model.best_rule) return;
  char reason[400];
  va_list args;
  va_start(args, format);
  vsnprintf(reason, sizeof reason, format, args);
  va_end(args);
  model.best_rule = rule;
  if (line)
    snprintf(model.error, sizeof model.error, "rule %d: %s (line %d)", rule, reason, line);
  else
    snprintf(model.error, sizeof model.error, "rule %d: %s", rule, reason);
}

// mesh geometry
static int tile_x(int tile) { return tile % MeshX; }
static int tile_y(int tile) { return tile / MeshX; }

static int step(int tile, int dir) {
  int x = tile_x(tile);
  int y = tile_y(tile);
  switch (dir) {
    case 0: y--; break;
    case 1: x++; break;
    case 2: y++; break;
    default: x--; break;
  }
  if (x < 0 || x >= MeshX || y < 0 || y >= MeshY) return -1;
  return y * MeshX + x;
}

static int link_id(int from, int dir) {
  int x = tile_x(from);
  int y = tile_y(from);
  int vertical_base = 32 + 2 * (MeshX - 1) * MeshY;
  switch (dir) {
    case 1: return 32 + 2 * ((MeshX - 1) * y + x);
    case 3: return 32 + 2 * ((MeshX - 1) * y + x - 1) + 1;
    case 2: return vertical_base + 2 * (MeshX * y + x);
    default: return vertical_base + 2 * (MeshX * (y - 1) + x) + 1;
  }
}

static int xy_dirs(int src, int dst, int *dirs) {
  int n = 0;
  int dx = tile_x(dst) - tile_x(src);
  int dy = tile_y(dst) - tile_y(src);
  for (; dx > 0; dx--) dirs[n++] = 1;
  for (; dx < 0; dx++) dirs[n++] = 3;
  for (; dy > 0; dy--) dirs[n++] = 2;
  for (; dy < 0; dy++) dirs[n++] = 0;
  return n;
}

// route encoding: absolute first code, relative turns, eject
static int encode_route(const int *dirs, int hops, unsigned *route) {
  unsigned value = (unsigned)dirs[0];
  for (int k = 1; k < hops; k++) {
    int turn = (dirs[k] - dirs[k - 1]) & 3;
    unsigned code;
    if (turn == 0)
      code = 0;
    else if (turn == 3)
      code = 1;
    else if (turn == 1)
      code = 2;
    else
      return 0;
    value |= code << (2 * k);
  }
  value |= 3u << (2 * hops);
  *route = value;
  return 1;
}

static int west_first(const int *dirs, int hops) {
  int other = 0;
  for (int k = 0; k < hops; k++) {
    if (dirs[k] != 3)
      other = 1;
    else if (other)
      return 0;
  }
  return 1;
}

// walk a direction list; 0 when it leaves the mesh
static int walk(int src, const int *dirs, int hops, int *routers, int *links) {
  int tile = src;
  routers[0] = src;
  for (int k = 0; k < hops; k++) {
    int next = step(tile, dirs[k]);
    if (next < 0) return 0;
    if (links) links[k] = link_id(tile, dirs[k]);
    tile = next;
    routers[k + 1] = tile;
  }
  return 1;
}

static int decode_route(unsigned route, int *dirs) {
  if (route >> 26) return -1;
  int heading = (int)(route & 3);
  dirs[0] = heading;
  for (int k = 1; k <= MaxHops; k++) {
    int code = (int)((route >> (2 * k)) & 3);
    if (code == 3) {
      if (route >> (2 * k + 2)) return -1;
      return k;
    }
    if (code == 1) heading = (heading + 3) & 3;
    if (code == 2) heading = (heading + 1) & 3;
    dirs[k] = heading;
  }
  return -1;
}

static int flits_of(int words) { return words + 2; }

int ppn_model_latency(int routers, int flits) {
  return TxDelay + 2 * routers + (flits - 1) + RxDelay;
}

// text parsing
static int parse_number(const char *text, long *value) {
  char *end;
  if (!text || !*text || *text == '-' || *text == '+') return 0;
  if (text[0] == '0' && (text[1] == 'x' || text[1] == 'X'))
    *value = strtol(text + 2, &end, 16);
  else {
    for (const char *p = text; *p; p++)
      if (!isdigit((unsigned char)*p)) return 0;
    *value = strtol(text, &end, 10);
  }
  return *end == 0 && end != text;
}

static int parse_dirs(const char *text, int *dirs, int *count) {
  int n = 0;
  for (const char *p = text; *p; p++) {
    int dir;
    switch (toupper((unsigned char)*p)) {
      case 'N': dir = 0; break;
      case 'E': dir = 1; break;
      case 'S': dir = 2; break;
      case 'W': dir = 3; break;
      default: return 0;
    }
    if (n < MaxDirs) dirs[n] = dir;
    n++;
  }
  *count = n;
  return n > 0;
}

typedef struct {
  int line;
  int count;
  char *words[16];
} tokens_t;

static int parse_error(int line, const char *format, ...) {
  char reason[400];
  va_list args;
  va_start(args, format);
  vsnprintf(reason, sizeof reason, format, args);
  va_end(args);
  snprintf(model.error, sizeof model.error, "parse error: %s (line %d)", reason, line);
  return -1;
}

static int number_arg(const tokens_t *tok, int index, long low, long high, const char *what, int *out) {
  long value;
  if (index >= tok->count) return parse_error(tok->line, "missing %s", what);
  if (!parse_number(tok->words[index], &value) || value < low || value > high)
    return parse_error(tok->line, "bad %s '%s'", what, tok->words[index]);
  *out = (int)value;
  return 0;
}

static int attachment_arg(const tokens_t *tok, int index, int *out) {
  if (index >= tok->count) return parse_error(tok->line, "missing attachment");
  if (!strcmp(tok->words[index], "a"))
    *out = MgrTileA;
  else if (!strcmp(tok->words[index], "b"))
    *out = MgrTileB;
  else
    return parse_error(tok->line, "bad attachment '%s'", tok->words[index]);
  return 0;
}

static void add_item(int type, int index) {
  model.items = (item_t *)grow(model.items, &model.item_cap, model.item_count, sizeof(item_t));
  model.items[model.item_count].type = type;
  model.items[model.item_count].index = index;
  model.item_count++;
}

static int parse_message(const tokens_t *tok, int mode) {
  message_t msg;
  memset(&msg, 0, sizeof msg);
  msg.line = tok->line;
  msg.mode = mode;
  const char *key = tok->words[0];
  int at;
  if (!strcmp(key, "tx")) {
    msg.kind = KindData;
    if (number_arg(tok, 1, 0, Tiles - 1, "source", &msg.src) ||
        number_arg(tok, 2, 0, MaxCycleTicks - 1, "instant", &msg.instant) ||
        number_arg(tok, 3, 0, Tiles - 1, "destination", &msg.dst) ||
        number_arg(tok, 4, 0, 15, "port", &msg.port) ||
        number_arg(tok, 5, 1, MaxWords, "words", &msg.words))
      return -1;
    at = 6;
  } else if (!strcmp(key, "sync")) {
    msg.kind = KindSync;
    msg.src = TimeMaster;
    msg.port = 16;
    msg.words = 2;
    if (number_arg(tok, 1, 0, MaxCycleTicks - 1, "instant", &msg.instant) ||
        number_arg(tok, 2, 0, Tiles - 1, "destination", &msg.dst))
      return -1;
    at = 3;
  } else if (!strcmp(key, "probe")) {
    msg.kind = KindProbe;
    msg.port = 17;
    msg.words = 1;
    if (number_arg(tok, 1, 0, Tiles - 1, "source", &msg.src) ||
        number_arg(tok, 2, 0, MaxCycleTicks - 1, "instant", &msg.instant) ||
        number_arg(tok, 3, 0, Tiles - 1, "destination", &msg.dst))
      return -1;
    at = 4;
  } else if (!strcmp(key, "report")) {
    msg.kind = KindReport;
    msg.port = 18;
    msg.words = 8;
    if (number_arg(tok, 1, 0, Tiles - 1, "source", &msg.src) ||
        number_arg(tok, 2, 0, MaxCycleTicks - 1, "instant", &msg.instant) ||
        attachment_arg(tok, 3, &msg.dst))
      return -1;
    at = 4;
  } else {
    msg.kind = KindDecision;
    msg.port = 19;
    msg.words = 2;
    if (attachment_arg(tok, 1, &msg.src) ||
        number_arg(tok, 2, 0, MaxCycleTicks - 1, "instant", &msg.instant) ||
        number_arg(tok, 3, 0, Tiles - 1, "destination", &msg.dst))
      return -1;
    at = 4;
  }
  if (at < tok->count) {
    if (!parse_dirs(tok->words[at], msg.dirs, &msg.ndirs))
      return parse_error(tok->line, "bad route '%s'", tok->words[at]);
    at++;
  } else {
    msg.ndirs = xy_dirs(msg.src, msg.dst, msg.dirs);
  }
  if (at < tok->count) return parse_error(tok->line, "extra word '%s'", tok->words[at]);
  if (model.parsed_in_mode[mode] == MaxModeMessages)
    return parse_error(tok->line, "more than %d messages in mode %d", MaxModeMessages, mode);
  model.parsed_in_mode[mode]++;
  model.messages = (message_t *)grow(model.messages, &model.message_cap, model.message_count,
                                     sizeof(message_t));
  model.messages[model.message_count] = msg;
  add_item(ItemMessage, model.message_count);
  model.message_count++;
  return 0;
}

static int parse_power(const tokens_t *tok, int mode) {
  power_t power;
  memset(&power, 0, sizeof power);
  power.line = tok->line;
  power.mode = mode;
  if (number_arg(tok, 1, 0, Tiles - 1, "tile", &power.tile) ||
      number_arg(tok, 2, 0, MaxCycleTicks - 1, "instant", &power.instant))
    return -1;
  if (tok->count < 4) return parse_error(tok->line, "missing power operation");
  const char *op = tok->words[3];
  if (!strcmp(op, "quiesce"))
    power.op = 0;
  else if (!strcmp(op, "wake"))
    power.op = 1;
  else if (!strcmp(op, "perf"))
    power.op = 2;
  else
    return parse_error(tok->line, "bad power operation '%s'", op);
  if (power.op == 2) {
    if (number_arg(tok, 4, 0, 15, "level", &power.level)) return -1;
    if (tok->count > 5) return parse_error(tok->line, "extra word '%s'", tok->words[5]);
  } else if (tok->count > 4) {
    return parse_error(tok->line, "extra word '%s'", tok->words[4]);
  }
  model.powers = (power_t *)grow(model.powers, &model.power_cap, model.power_count, sizeof(power_t));
  model.powers[model.power_count] = power;
  add_item(ItemPower, model.power_count);
  model.power_count++;
  return 0;
}

static void push_branch(const branch_t *branch) {
  model.branches = (branch_t *)grow(model.branches, &model.branch_cap, model.branch_count,
                                    sizeof(branch_t));
  model.branches[model.branch_count] = *branch;
  model.chain[branch->mode][model.chain_len[branch->mode]++] = model.branch_count;
  model.branch_count++;
}

static int parse_branch(const tokens_t *tok, int mode) {
  branch_t branch;
  memset(&branch, 0, sizeof branch);
  branch.line = tok->line;
  branch.mode = mode;
  if (number_arg(tok, 1, 0, MaxCycleTicks - 1, "instant", &branch.instant) ||
      number_arg(tok, 2, 0, 255, "mask", &branch.mask) ||
      number_arg(tok, 3, 0, 255, "match", &branch.match) ||
      number_arg(tok, 4, 0, NumModes - 1, "target", &branch.target))
    return -1;
  if (tok->count > 5) return parse_error(tok->line, "extra word '%s'", tok->words[5]);
  if (model.chain_len[mode] >= ListEntries) return parse_error(tok->line, "branch chain too long");
  push_branch(&branch);
  add_item(ItemBranch, model.branch_count - 1);
  return 0;
}

static int parse_mark(const tokens_t *tok, int mode) {
  int tile, port;
  if (number_arg(tok, 1, 0, Tiles - 1, "tile", &tile)) return -1;
  if (tok->count < 3) return parse_error(tok->line, "missing tx or rx");
  int rx = !strcmp(tok->words[2], "rx");
  if (!rx && strcmp(tok->words[2], "tx")) return parse_error(tok->line, "bad side '%s'", tok->words[2]);
  if (number_arg(tok, 3, 0, 15, "port", &port)) return -1;
  if (tok->count > 4) return parse_error(tok->line, "extra word '%s'", tok->words[4]);
  if (rx)
    model.rx_pairs[mode][tile] |= 1u << port;
  else
    model.tx_pairs[mode][tile] |= 1u << port;
  return 0;
}

static int parse_beroute(const tokens_t *tok) {
  int src, dst, dirs[MaxDirs], count;
  if (number_arg(tok, 1, 0, Tiles - 1, "source", &src) ||
      number_arg(tok, 2, 0, Tiles - 1, "destination", &dst))
    return -1;
  if (tok->count < 4) return parse_error(tok->line, "missing route");
  if (tok->count > 4) return parse_error(tok->line, "extra word '%s'", tok->words[4]);
  if (src == dst) return parse_error(tok->line, "route from a tile to itself");
  if (!parse_dirs(tok->words[3], dirs, &count))
    return parse_error(tok->line, "bad route '%s'", tok->words[3]);
  if (model.be_line[src][dst]) return parse_error(tok->line, "second route %d to %d", src, dst);
  model.be_line[src][dst] = tok->line;

  int routers[MaxHops + 1];
  unsigned route = 0;
  if (count > MaxHops) {
    refuse(9, tok->line, "BE route %d to %d has %d hops, more than %d", src, dst, count, MaxHops);
  } else if (!walk(src, dirs, count, routers, NULL)) {
    refuse(9, tok->line, "BE route %d to %d leaves the mesh", src, dst);
  } else if (routers[count] != dst) {
    refuse(9, tok->line, "BE route %d to %d ends at tile %d", src, dst, routers[count]);
  } else if (!encode_route(dirs, count, &route)) {
    refuse(9, tok->line, "BE route %d to %d turns back", src, dst);
  } else if (!west_first(dirs, count)) {
    refuse(9, tok->line, "BE route %d to %d breaks west-first", src, dst);
  }
  model.be_route[src][dst] = route;
  return 0;
}

static int parse_line(char *text, int line, int *mode, int *mode_seen) {
  tokens_t tok;
  tok.line = line;
  tok.count = 0;
  char *hash = strchr(text, '#');
  if (hash) *hash = 0;
  for (char *word = strtok(text, " \t\r\n"); word; word = strtok(NULL, " \t\r\n")) {
    if (tok.count == 16) return parse_error(line, "too many words");
    tok.words[tok.count++] = word;
  }
  if (!tok.count) return 0;
  const char *key = tok.words[0];

  if (!strcmp(key, "cycle")) {
    if (model.has_cycle) return parse_error(line, "second cycle line");
    if (number_arg(&tok, 1, 1, 0x7fffffff, "cycle length", &model.cycle_len)) return -1;
    if (tok.count > 2) return parse_error(line, "extra word '%s'", tok.words[2]);
    model.has_cycle = 1;
    return 0;
  }
  if (!strcmp(key, "eval")) {
    if (model.has_eval) return parse_error(line, "second eval line");
    if (number_arg(&tok, 1, 0, MaxCycleTicks - 1, "eval tick", &model.eval_tick)) return -1;
    if (tok.count > 2) return parse_error(line, "extra word '%s'", tok.words[2]);
    model.has_eval = 1;
    return 0;
  }
  if (!strcmp(key, "beroute")) return parse_beroute(&tok);
  if (!strcmp(key, "mode")) {
    if (number_arg(&tok, 1, 0, NumModes - 1, "mode", mode)) return -1;
    if (tok.count > 2) return parse_error(line, "extra word '%s'", tok.words[2]);
    model.mode_defined[*mode] = 1;
    *mode_seen = 1;
    return 0;
  }

  // the lines below belong to the current mode
  model.mode_defined[*mode] = 1;
  if (!strcmp(key, "tx") || !strcmp(key, "sync") || !strcmp(key, "probe") ||
      !strcmp(key, "report") || !strcmp(key, "decision"))
    return parse_message(&tok, *mode);
  if (!strcmp(key, "power")) return parse_power(&tok, *mode);
  if (!strcmp(key, "branch")) return parse_branch(&tok, *mode);
  if (!strcmp(key, "mark")) return parse_mark(&tok, *mode);
  return parse_error(line, "unknown keyword '%s'", key);
}

static int read_text(FILE *file) {
  char text[4096];
  int line = 0;
  int mode = 0;
  int mode_seen = 0;
  int status = 0;
  while (fgets(text, sizeof text, file)) {
    line++;
    if (!strchr(text, '\n') && !feof(file)) {
      status = parse_error(line, "line too long");
      break;
    }
    status = parse_line(text, line, &mode, &mode_seen);
    if (status) break;
  }
  if (status) return status;
  if (!model.has_cycle) return parse_error(line, "no cycle line");
  if (!mode_seen) model.mode_defined[0] = 1;
  if (!model.mode_defined[0]) return parse_error(line, "mode 0 is missing");
  return 0;
}

// default branches and chain checks
static int finish_chains(void) {
  for (int m = 0; m < NumModes; m++) {
    if (!model.mode_defined[m]) continue;
    if (!model.chain_len[m]) {
      branch_t branch;
      memset(&branch, 0, sizeof branch);
      branch.mode = m;
      branch.instant = model.cycle_len > BranchMargin ? model.cycle_len - BranchMargin : 0;
      branch.target = m;
      push_branch(&branch);
    }
    const branch_t *last = &model.branches[model.chain[m][model.chain_len[m] - 1]];
    if (last->mask || last->match)
      return parse_error(last->line, "last branch of mode %d is not unconditional", m);
    for (int k = 0; k < model.chain_len[m]; k++) {
      const branch_t *branch = &model.branches[model.chain[m][k]];
      if (!model.mode_defined[branch->target])
        return parse_error(branch->line, "branch target mode %d is not defined", branch->target);
    }
  }
  return 0;
}

// routes, paths and delivery ticks of every message
static void resolve_messages(void) {
  for (int i = 0; i < model.message_count; i++) {
    message_t *msg = &model.messages[i];
    const char *name = kind_names[msg->kind];
    msg->hops = msg->ndirs;
    if (msg->src == msg->dst) {
      refuse(9, msg->line, "%s from tile %d to itself has no route", name, msg->src);
    } else if (msg->ndirs > MaxHops) {
      refuse(9, msg->line, "%s route %d to %d has %d hops, more than %d", name, msg->src, msg->dst,
             msg->ndirs, MaxHops);
    } else if (!walk(msg->src, msg->dirs, msg->hops, msg->routers, msg->links)) {
      refuse(9, msg->line, "%s route %d to %d leaves the mesh", name, msg->src, msg->dst);
    } else if (msg->routers[msg->hops] != msg->dst) {
      refuse(9, msg->line, "%s route %d to %d ends at tile %d", name, msg->src, msg->dst,
             msg->routers[msg->hops]);
    } else if (!encode_route(msg->dirs, msg->hops, &msg->route)) {
      refuse(9, msg->line, "%s route %d to %d turns back", name, msg->src, msg->dst);
    } else {
      msg->path_ok = 1;
    }
    msg->delivery = msg->instant + ppn_model_latency(msg->hops + 1, flits_of(msg->words));
    msg->partner = -1;
    int m = msg->mode;
    msg->mode_index = model.mode_message_count[m];
    model.mode_messages[m][model.mode_message_count[m]++] = i;
  }
}

static void default_be_routes(void) {
  for (int src = 0; src < Tiles; src++)
    for (int dst = 0; dst < Tiles; dst++) {
      if (src == dst || model.be_line[src][dst]) continue;
      int dirs[MaxDirs];
      int hops = xy_dirs(src, dst, dirs);
      encode_route(dirs, hops, &model.be_route[src][dst]);
    }
}

// rule 1: injection spacing, rule 2: before the branch instant
// the TX walker reads one entry per two ticks, so a power entry keeps two ticks from its neighbours
enum { PowerSpacing = 2 };

// the guardian takes the new mode on tick 0, so its first window can open on tick 2
enum { MinTxInstant = 1 };

typedef struct {
  int instant;
  int flits;
  int line;
  int power;
} tx_slot_t;

static int compare_tx_slot(const void *a, const void *b) {
  const tx_slot_t *x = (const tx_slot_t *)a;
  const tx_slot_t *y = (const tx_slot_t *)b;
  if (x->instant != y->instant) return x->instant < y->instant ? -1 : 1;
  return x->line - y->line;
}

static void check_tx_lists(int m) {
  int branch_instant = model.branches[model.chain[m][0]].instant;
  int branch_line = model.branches[model.chain[m][0]].line;
  if (branch_instant < MinBranchInstant)
    refuse(2, branch_line, "branch instant %d of mode %d is below %d", branch_instant, m,
           MinBranchInstant);

  tx_slot_t *slots = (tx_slot_t *)malloc(sizeof(tx_slot_t) * (model.message_count + model.power_count + 1));
  for (int t = 0; t < Tiles; t++) {
    int n = 0;
    for (int k = 0; k < model.mode_message_count[m]; k++) {
      const message_t *msg = &model.messages[model.mode_messages[m][k]];
      if (msg->src != t) continue;
      slots[n].instant = msg->instant;
      slots[n].flits = flits_of(msg->words);
      slots[n].line = msg->line;
      slots[n].power = 0;
      n++;
    }
    for (int k = 0; k < model.power_count; k++) {
      const power_t *power = &model.powers[k];
      if (power->mode != m || power->tile != t) continue;
      slots[n].instant = power->instant;
      slots[n].flits = 0;
      slots[n].line = power->line;
      slots[n].power = 1;
      n++;
    }
    qsort(slots, (size_t)n, sizeof(tx_slot_t), compare_tx_slot);
    for (int k = 0; k < n; k++) {
      if (slots[k].instant < MinTxInstant)
        refuse(2, slots[k].line, "TX list instant %d of tile %d is below %d", slots[k].instant, t,
               MinTxInstant);
      if (slots[k].instant >= branch_instant)
        refuse(2, slots[k].line, "TX list instant %d of tile %d is not before branch instant %d",
               slots[k].instant, t, branch_instant);
      if (k == 0) continue;
      const tx_slot_t *prev = &slots[k - 1];
      if ((slots[k].power || prev->power) && slots[k].instant - prev->instant < PowerSpacing)
        refuse(1, slots[k].line, "power entry of tile %d at %d is within %d ticks of another entry",
               t, slots[k].instant, PowerSpacing);
      if (slots[k].power) continue;
      int j = k - 1;
      while (j >= 0 && slots[j].power) j--;
      if (j >= 0 && slots[k].instant - slots[j].instant < slots[j].flits)
        refuse(1, slots[k].line, "tile %d fires at %d, %d ticks after a %d-flit message at %d", t,
               slots[k].instant, slots[k].instant - slots[j].instant, slots[j].flits,
               slots[j].instant);
    }
  }
  free(slots);
}

// rule 3: delivery and omission window inside the cycle, rule 4: branch margin
static void check_timing(int m) {
  for (int k = 0; k < model.mode_message_count[m]; k++) {
    const message_t *msg = &model.messages[model.mode_messages[m][k]];
    if (msg->delivery + OmitWindow >= model.cycle_len)
      refuse(3, msg->line, "delivery tick %d plus %d is not before the cycle end %d", msg->delivery,
             OmitWindow, model.cycle_len);
  }
  const branch_t *first = &model.branches[model.chain[m][0]];
  int need = BranchRootTicks + BranchEntryTicks * model.chain_len[m];
  if (need < BranchMargin) need = BranchMargin;
  if (model.cycle_len - first->instant < need)
    refuse(4, first->line, "branch instant %d of mode %d is %d ticks before the cycle end, needs %d",
           first->instant, m, model.cycle_len - first->instant, need);
}

// rules 5 and 6: reports and decisions
static int share_path(const message_t *a, const message_t *b, int end_router, char *what, size_t size) {
  for (int i = 0; i <= a->hops; i++)
    for (int j = 0; j <= b->hops; j++)
      if (a->routers[i] == b->routers[j] && a->routers[i] != end_router) {
        snprintf(what, size, "router %d", a->routers[i]);
        return 1;
      }
  for (int i = 0; i < a->hops; i++)
    for (int j = 0; j < b->hops; j++)
      if (a->links[i] == b->links[j]) {
        snprintf(what, size, "link %d", a->links[i]);
        return 1;
      }
  return 0;
}

static void check_agreement(int m) {
  int branch_instant = model.branches[model.chain[m][0]].instant;
  int first_decision = -1;
  int any_report = 0;
  int any_decision = 0;
  int report_to[Tiles][2];
  int decision_to[Tiles][2];
  memset(report_to, 0, sizeof report_to);
  memset(decision_to, 0, sizeof decision_to);

  for (int k = 0; k < model.mode_message_count[m]; k++) {
    const message_t *msg = &model.messages[model.mode_messages[m][k]];
    int side = msg->kind == KindReport ? msg->dst == MgrTileB : msg->src == MgrTileB;
    if (msg->kind == KindReport) {
      any_report = 1;
      report_to[msg->src][side] = 1;
      if (!model.has_eval)
        refuse(5, msg->line, "report copy without an eval tick");
      else if (msg->delivery >= model.eval_tick)
        refuse(5, msg->line, "report copy from tile %d arrives on %d, not before eval tick %d",
               msg->src, msg->delivery, model.eval_tick);
    }
    if (msg->kind == KindDecision) {
      any_decision = 1;
      decision_to[msg->dst][side] = 1;
      if (first_decision < 0 || msg->instant < first_decision) first_decision = msg->instant;
      if (msg->delivery >= branch_instant)
        refuse(5, msg->line, "decision copy for tile %d arrives on %d, not before branch instant %d",
               msg->dst, msg->delivery, branch_instant);
    }
  }
  if (model.has_eval && model.eval_tick >= model.cycle_len)
    refuse(5, 0, "eval tick %d is outside the cycle", model.eval_tick);
  if (model.has_eval && first_decision >= 0 && model.eval_tick >= first_decision)
    refuse(5, 0, "eval tick %d is not before the first decision slot %d of mode %d",
           model.eval_tick, first_decision, m);
  for (int t = 0; t < Tiles; t++)
    for (int side = 0; side < 2; side++) {
      int attachment = side ? MgrTileB : MgrTileA;
      if (t == attachment) continue;
      if (any_report && !report_to[t][side])
        refuse(5, 0, "mode %d has no report copy from tile %d to attachment %c", m, t,
               side ? 'b' : 'a');
      if (any_decision && !decision_to[t][side])
        refuse(5, 0, "mode %d has no decision copy from attachment %c to tile %d", m,
               side ? 'b' : 'a', t);
    }

  for (int i = 0; i < model.mode_message_count[m]; i++) {
    const message_t *a = &model.messages[model.mode_messages[m][i]];
    if (!a->path_ok || (a->kind != KindReport && a->kind != KindDecision)) continue;
    for (int j = i + 1; j < model.mode_message_count[m]; j++) {
      const message_t *b = &model.messages[model.mode_messages[m][j]];
      if (!b->path_ok || b->kind != a->kind) continue;
      char what[32];
      if (a->kind == KindReport && a->src == b->src && a->dst != b->dst &&
          share_path(a, b, a->src, what, sizeof what))
        refuse(6, b->line, "report copies from tile %d share %s", a->src, what);
      if (a->kind == KindDecision && a->dst == b->dst && a->src != b->src &&
          share_path(a, b, a->dst, what, sizeof what))
        refuse(6, b->line, "decision copies to tile %d share %s", a->dst, what);
    }
  }
}

// rule 11: copies of a marked TX buffer pair up in TX list order
static int compare_tx_order(const void *a, const void *b) {
  const message_t *x = &model.messages[*(const int *)a];
  const message_t *y = &model.messages[*(const int *)b];
  if (x->instant != y->instant) return x->instant < y->instant ? -1 : 1;
  return x->line - y->line;
}

static int marked(const unsigned *marks, int tile, int port) {
  return port < 16 && (marks[tile] >> port & 1);
}

static void pair_messages(int m) {
  int *list = (int *)malloc(sizeof(int) * ((size_t)model.mode_message_count[m] + 1));
  for (int t = 0; t < Tiles; t++) {
    int n = 0;
    for (int k = 0; k < model.mode_message_count[m]; k++)
      if (model.messages[model.mode_messages[m][k]].src == t) list[n++] = model.mode_messages[m][k];
    qsort(list, (size_t)n, sizeof(int), compare_tx_order);
    for (int k = 0; k < n; k++) {
      message_t *a = &model.messages[list[k]];
      if (a->kind != KindData || !marked(model.tx_pairs[m], t, a->port)) continue;
      message_t *b = k + 1 < n ? &model.messages[list[k + 1]] : NULL;
      if (!b || b->kind != KindData || b->port != a->port) {
        refuse(11, a->line, "mode %d: copy A of tile %d buffer %d has no copy B as the next TX entry", m, t,
               a->port);
        continue;
      }
      if (b->dst != a->dst)
        refuse(11, b->line, "mode %d: copies of tile %d buffer %d go to tiles %d and %d", m, t, a->port, a->dst,
               b->dst);
      else if (b->words != a->words)
        refuse(11, b->line, "mode %d: copies of tile %d buffer %d carry %d and %d words", m, t, a->port, a->words,
               b->words);
      else if (!marked(model.rx_pairs[m], a->dst, a->port))
        refuse(11, a->line, "mode %d: RX buffer %d of tile %d is not marked for the pair from tile %d", m, a->port,
               a->dst, t);
      a->paired = b->paired = 1;
      a->copy = 0;
      b->copy = 1;
      a->partner = list[k + 1];
      b->partner = list[k];
      k++;
    }
  }
  free(list);
  for (int k = 0; k < model.mode_message_count[m]; k++) {
    const message_t *msg = &model.messages[model.mode_messages[m][k]];
    if (msg->kind == KindData && !msg->paired && marked(model.rx_pairs[m], msg->dst, msg->port))
      refuse(11, msg->line, "mode %d: marked RX buffer %d of tile %d receives an unpaired message from tile %d", m,
             msg->port, msg->dst, msg->src);
  }
}

static void resource_name(int res, char *name, size_t size) {
  if (res < Tiles) {
    snprintf(name, size, "tile %d", res);
  } else if (res < 2 * Tiles) {
    snprintf(name, size, "router %d", res - Tiles);
  } else {
    for (int t = 0; t < Tiles; t++)
      for (int d = 0; d < 4; d++)
        if (step(t, d) >= 0 && link_id(t, d) == res) snprintf(name, size, "link %d>%d", t, step(t, d));
  }
}

// rule 12: the copies share no link and no router but the two end routers
static void check_pair_routes(int m) {
  for (int k = 0; k < model.mode_message_count[m]; k++) {
    const message_t *a = &model.messages[model.mode_messages[m][k]];
    if (!a->paired || a->copy) continue;
    const message_t *b = &model.messages[a->partner];
    if (!a->path_ok || !b->path_ok) continue;
    int shared = -1;
    for (int i = 1; i < a->hops && shared < 0; i++)
      for (int j = 1; j < b->hops; j++)
        if (a->routers[i] == b->routers[j] && a->routers[i] != a->src && a->routers[i] != a->dst) {
          shared = Tiles + a->routers[i];
          break;
        }
    for (int i = 0; i < a->hops && shared < 0; i++)
      for (int j = 0; j < b->hops; j++)
        if (a->links[i] == b->links[j]) {
          shared = a->links[i];
          break;
        }
    char name[32] = "";
    if (shared >= 0) {
      resource_name(shared, name, sizeof name);
      refuse(12, b->line, "mode %d: copies of tile %d buffer %d to tile %d share %s", m, a->src, a->port, a->dst,
             name);
    }
  }
}

// rule 7: every TT flit hop by hop
static int compare_hop(const void *a, const void *b) {
  const hop_t *x = (const hop_t *)a;
  const hop_t *y = (const hop_t *)b;
  if (x->key != y->key) return x->key < y->key ? -1 : 1;
  return x->message - y->message;
}

static void check_collisions(int m) {
  size_t count = 0;
  for (int k = 0; k < model.mode_message_count[m]; k++) {
    const message_t *msg = &model.messages[model.mode_messages[m][k]];
    if (msg->path_ok) count += (size_t)(msg->hops + 1) * (size_t)flits_of(msg->words);
  }
  if (!count) return;
  hop_t *hops = (hop_t *)malloc(sizeof(hop_t) * count);
  size_t n = 0;
  for (int k = 0; k < model.mode_message_count[m]; k++) {
    int index = model.mode_messages[m][k];
    const message_t *msg = &model.messages[index];
    if (!msg->path_ok) continue;
    for (int r = 0; r <= msg->hops; r++) {
      int port = r < msg->hops ? msg->dirs[r] : PortLocal;
      for (int f = 0; f < flits_of(msg->words); f++) {
        uint64_t tick = (uint64_t)(msg->instant + TxDelay + 2 * r + 1 + f);
        hops[n].key = tick << 8 | (uint64_t)(msg->routers[r] * 8 + port);
        hops[n].message = index;
        n++;
      }
    }
  }
  qsort(hops, n, sizeof(hop_t), compare_hop);
  for (size_t k = 1; k < n; k++) {
    if (hops[k].key != hops[k - 1].key) continue;
    const message_t *a = &model.messages[hops[k - 1].message];
    const message_t *b = &model.messages[hops[k].message];
    int router = (int)(hops[k].key & 0xff) / 8;
    int port = (int)(hops[k].key & 0xff) % 8;
    refuse(7, b->line, "mode %d: flits of lines %d and %d meet at router %d output %d on tick %d", m,
           a->line, b->line, router, port, (int)(hops[k].key >> 8));
    break;
  }
  free(hops);
}

// rule 8: guard windows and list entries per bank
static void push_window(int tile, int start, int length) {
  model.windows[tile] = (uint32_t *)grow(model.windows[tile], &model.window_cap[tile],
                                         model.window_count[tile], sizeof(uint32_t));
  model.windows[tile][model.window_count[tile]++] =
      (uint32_t)start | (uint32_t)length << 20;
}

static int compare_window(const void *a, const void *b) {
  const window_t *x = (const window_t *)a;
  const window_t *y = (const window_t *)b;
  return x->start - y->start;
}

static void build_windows(void) {
  window_t *spans = (window_t *)malloc(sizeof(window_t) * (model.message_count + 1));
  for (int t = 0; t < Tiles; t++) {
    for (int m = 0; m < NumModes; m++) {
      if (!model.mode_defined[m]) continue;
      int n = 0;
      for (int k = 0; k < model.mode_message_count[m]; k++) {
        const message_t *msg = &model.messages[model.mode_messages[m][k]];
        if (msg->src != t) continue;
        spans[n].start = msg->instant + 1;
        spans[n].length = flits_of(msg->words);
        n++;
      }
      qsort(spans, (size_t)n, sizeof(window_t), compare_window);
      model.guard_root[t][m] = model.window_count[t];
      // a tile that sends nothing in a mode gets one empty window, so the guardian never opens
      if (!n) push_window(t, 0, 0);
      int start = 0;
      int length = 0;
      for (int k = 0; k < n; k++) {
        if (length && spans[k].start == start + length && length + spans[k].length <= MaxWindowLength) {
          length += spans[k].length;
          continue;
        }
        if (length) push_window(t, start, length);
        start = spans[k].start;
        length = spans[k].length;
      }
      if (length) push_window(t, start, length);
      model.windows[t][model.window_count[t] - 1] |= 1u << 31;
    }
  }
  free(spans);
}

static int list_entries(int tile) {
  int count = 0;
  for (int m = 0; m < NumModes; m++)
    if (model.mode_defined[m]) count += model.chain_len[m];
  for (int i = 0; i < model.message_count; i++) {
    if (model.messages[i].src == tile) count++;
    if (model.messages[i].dst == tile) count++;
  }
  for (int i = 0; i < model.power_count; i++)
    if (model.powers[i].tile == tile) count++;
  return count;
}

static void check_capacity(void) {
  for (int t = 0; t < Tiles; t++)
    if (model.window_count[t] > GuardWindows)
      refuse(8, 0, "tile %d needs %d guard windows, more than %d", t, model.window_count[t],
             GuardWindows);
  for (int t = 0; t < Tiles; t++) {
    int count = list_entries(t);
    if (count > ListEntries)
      refuse(8, 0, "tile %d needs %d list entries, more than %d", t, count, ListEntries);
  }
}

// bank images
static slot_t slots[Tiles][BankEntries];

static int compare_by_instant(const void *a, const void *b) {
  const int *x = (const int *)a;
  const int *y = (const int *)b;
  if (x[0] != y[0]) return x[0] < y[0] ? -1 : 1;
  return x[1] - y[1];
}

static void link_list(int tile, int *pairs, int n, int *root) {
  qsort(pairs, (size_t)n, 2 * sizeof(int), compare_by_instant);
  *root = n ? pairs[1] : 0;
  for (int k = 0; k < n; k++) slots[tile][pairs[2 * k + 1]].next = k + 1 < n ? pairs[2 * k + 3] : 0;
}

// an RX pair sits at the earlier of its two ticks, copy A's entry first
static int compare_rx_row(const void *a, const void *b) {
  const int *x = (const int *)a;
  const int *y = (const int *)b;
  for (int k = 0; k < 3; k++)
    if (x[k] != y[k]) return x[k] < y[k] ? -1 : 1;
  return 0;
}

static void link_rx_list(int tile, int *rows, int n, int *root) {
  qsort(rows, (size_t)n, 4 * sizeof(int), compare_rx_row);
  *root = n ? rows[3] : 0;
  for (int k = 0; k < n; k++) slots[tile][rows[4 * k + 3]].next = k + 1 < n ? rows[4 * k + 7] : 0;
}

static void compile_banks(void) {
  memset(slots, 0, sizeof slots);
  int next_addr[Tiles];
  for (int t = 0; t < Tiles; t++) next_addr[t] = FirstListEntry;

  // addresses in text order, default branches last
  for (int k = 0; k < model.item_count; k++) {
    const item_t *item = &model.items[k];
    if (item->type == ItemMessage) {
      message_t *msg = &model.messages[item->index];
      msg->tx_addr = next_addr[msg->src]++;
      msg->rx_addr = next_addr[msg->dst]++;
      slot_t *tx = &slots[msg->src][msg->tx_addr];
      tx->kind = EntryTx;
      tx->instant = msg->instant;
      tx->route = msg->route;
      tx->tile = msg->dst;
      tx->port = msg->port;
      tx->words = msg->words;
      slot_t *rx = &slots[msg->dst][msg->rx_addr];
      *rx = *tx;
      rx->kind = EntryRx;
      rx->instant = msg->delivery;
      rx->tile = msg->src;
    } else if (item->type == ItemPower) {
      power_t *power = &model.powers[item->index];
      power->addr = next_addr[power->tile]++;
      slot_t *slot = &slots[power->tile][power->addr];
      slot->kind = EntryPower;
      slot->instant = power->instant;
      slot->op = power->op;
      slot->level = power->level;
    } else {
      branch_t *branch = &model.branches[item->index];
      for (int t = 0; t < Tiles; t++) branch->addr[t] = next_addr[t]++;
    }
  }
  for (int b = 0; b < model.branch_count; b++) {
    branch_t *branch = &model.branches[b];
    if (branch->line) continue;
    for (int t = 0; t < Tiles; t++) branch->addr[t] = next_addr[t]++;
  }
  for (int b = 0; b < model.branch_count; b++) {
    const branch_t *branch = &model.branches[b];
    for (int t = 0; t < Tiles; t++) {
      slot_t *slot = &slots[t][branch->addr[t]];
      slot->kind = EntryBranch;
      slot->instant = branch->instant;
      slot->mask = branch->mask;
      slot->match = branch->match;
      slot->target = branch->target;
    }
  }

  // lists and headers
  int *pairs = (int *)malloc(sizeof(int) * 4 * (model.message_count + model.power_count + 1));
  for (int t = 0; t < Tiles; t++) {
    memset(model.entry_lo[t], 0, sizeof model.entry_lo[t]);
    memset(model.entry_hi[t], 0, sizeof model.entry_hi[t]);
    for (int m = 0; m < NumModes; m++) {
      if (!model.mode_defined[m]) continue;
      int n = 0;
      int tx_root;
      int rx_root;
      for (int k = 0; k < model.mode_message_count[m]; k++) {
        const message_t *msg = &model.messages[model.mode_messages[m][k]];
        if (msg->src != t) continue;
        pairs[2 * n] = msg->instant;
        pairs[2 * n + 1] = msg->tx_addr;
        n++;
      }
      for (int k = 0; k < model.power_count; k++) {
        const power_t *power = &model.powers[k];
        if (power->mode != m || power->tile != t) continue;
        pairs[2 * n] = power->instant;
        pairs[2 * n + 1] = power->addr;
        n++;
      }
      link_list(t, pairs, n, &tx_root);
      n = 0;
      for (int k = 0; k < model.mode_message_count[m]; k++) {
        const message_t *msg = &model.messages[model.mode_messages[m][k]];
        if (msg->dst != t) continue;
        int *row = &pairs[4 * n];
        row[0] = msg->delivery;
        row[1] = msg->rx_addr;
        row[2] = 0;
        row[3] = msg->rx_addr;
        if (msg->paired) {
          const message_t *other = &model.messages[msg->partner];
          const message_t *first = msg->copy ? other : msg;
          if (other->delivery < row[0]) row[0] = other->delivery;
          row[1] = first->rx_addr;
          row[2] = msg->copy;
        }
        n++;
      }
      link_rx_list(t, pairs, n, &rx_root);
      for (int k = 0; k < model.chain_len[m]; k++) {
        const branch_t *branch = &model.branches[model.chain[m][k]];
        slots[t][branch->addr[t]].next =
            k + 1 < model.chain_len[m] ? model.branches[model.chain[m][k + 1]].addr[t] : 0;
      }
      int branch_root = model.branches[model.chain[m][0]].addr[t];
      // a mode with decision slots takes its branch by agreement
      int agreed = 0;
      for (int k = 0; k < model.mode_message_count[m]; k++)
        if (model.messages[model.mode_messages[m][k]].kind == KindDecision) agreed = 1;
      model.entry_lo[t][m] = (uint64_t)tx_root | (uint64_t)rx_root << 10 |
                             (uint64_t)branch_root << 20 | (uint64_t)1 << 30 |
                             (uint64_t)agreed << 31 | (uint64_t)model.tx_pairs[m][t] << 32 |
                             (uint64_t)model.rx_pairs[m][t] << 48;
    }

    for (int a = FirstListEntry; a < next_addr[t]; a++) {
      const slot_t *slot = &slots[t][a];
      uint64_t lo = (uint64_t)slot->kind | (uint64_t)slot->instant << 2 | (uint64_t)slot->next << 22;
      unsigned hi = 0;
      if (slot->kind == EntryTx || slot->kind == EntryRx) {
        uint64_t upper = (uint64_t)slot->route | (uint64_t)slot->tile << 26 |
                         (uint64_t)slot->port << 30 | (uint64_t)(slot->words - 1) << 35;
        lo |= upper << 32;
        hi = (unsigned)(upper >> 32) & 0x3f;
      } else if (slot->kind == EntryBranch) {
        lo |= (uint64_t)slot->mask << 32 | (uint64_t)slot->match << 40 | (uint64_t)slot->target << 48;
      } else {
        lo |= (uint64_t)slot->op << 32 | (uint64_t)slot->level << 34;
      }
      model.entry_lo[t][a] = lo;
      model.entry_hi[t][a] = hi;
    }
    model.entry_count[t] = next_addr[t];
  }
  free(pairs);
}

// rule 13: the flit-level simulation runs on the compiled image, so this check comes last
static const char *fault_names[] = {"none", "drop", "corrupt", "delay", "misroute"};

static int fault_rule = 1;

void model_fault_rule(int on) { fault_rule = on; }

static void check_faults(void) {
  for (int m = 0; m < NumModes; m++) {
    int pair, kind, site;
    if (!model.mode_defined[m] || !stim_rule13(m, NULL, &pair, &kind, &site)) continue;
    const message_t *a = &model.messages[model.mode_messages[m][pair]];
    char name[32] = "";
    resource_name(site, name, sizeof name);
    refuse(13, a->line, "mode %d: a %s at %s (id %d) loses both copies of tile %d buffer %d to tile %d fired on %d",
           m, fault_names[kind], name, site, a->src, a->port, a->dst, a->instant);
    return;
  }
}

int ppn_model_load(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) {
    clear_model();
    snprintf(model.error, sizeof model.error, "parse error: cannot open %s", path);
    return -1;
  }
  int status = model_load_stream(file);
  fclose(file);
  return status;
}

int model_load_stream(FILE *file) {
  clear_model();
  int status = read_text(file);
  if (!status) status = finish_chains();
  if (status) {
    char saved[sizeof model.error];
    memcpy(saved, model.error, sizeof saved);
    clear_model();
    memcpy(model.error, saved, sizeof saved);
    return -1;
  }

  resolve_messages();
  default_be_routes();
  if (model.cycle_len < MinCycleTicks || model.cycle_len > MaxCycleTicks)
    refuse(10, 0, "cycle length %d is outside %d to %d", model.cycle_len, MinCycleTicks,
           MaxCycleTicks);
  for (int m = 0; m < NumModes; m++) {
    if (!model.mode_defined[m]) continue;
    check_tx_lists(m);
    check_timing(m);
    check_agreement(m);
    check_collisions(m);
    pair_messages(m);
    check_pair_routes(m);
  }
  build_windows();
  check_capacity();

  if (model.best_rule) return model.best_rule;
  compile_banks();
  model.loaded = 1;
  if (fault_rule) check_faults();
  if (model.best_rule) {
    model.loaded = 0;
    return model.best_rule;
  }
  model.error[0] = 0;
  return 0;
}

const char *ppn_model_error(void) { return model.error; }

int ppn_model_cycle_len(void) { return model.loaded ? model.cycle_len : 0; }

static int tile_ok(int tile) { return model.loaded && tile >= 0 && tile < Tiles; }

int ppn_model_entry_count(int tile) { return tile_ok(tile) ? model.entry_count[tile] : 0; }

int ppn_model_entry_word(int tile, int addr, int word) {
  if (!tile_ok(tile) || addr < 0 || addr >= BankEntries) return 0;
  switch (word) {
    case 0: return (int)(uint32_t)model.entry_lo[tile][addr];
    case 1: return (int)(uint32_t)(model.entry_lo[tile][addr] >> 32);
    case 2: return (int)model.entry_hi[tile][addr];
    default: return 0;
  }
}

int ppn_model_window_count(int tile) { return tile_ok(tile) ? model.window_count[tile] : 0; }

int ppn_model_window(int tile, int idx) {
  if (!tile_ok(tile) || idx < 0 || idx >= model.window_count[tile]) return 0;
  return (int)model.windows[tile][idx];
}

int ppn_model_guard_root(int tile, int mode) {
  if (!tile_ok(tile) || mode < 0 || mode >= NumModes) return 0;
  return model.guard_root[tile][mode];
}

int ppn_model_be_route(int src, int dst) {
  if (!tile_ok(src) || dst < 0 || dst >= Tiles) return 0;
  return (int)model.be_route[src][dst];
}

int ppn_model_route_ok(int src, int dst, int route) {
  if (src < 0 || src >= Tiles || dst < 0 || dst >= Tiles) return 0;
  if (src == dst) return route == 0;
  int dirs[MaxHops + 1];
  int routers[MaxHops + 1];
  int hops = decode_route((unsigned)route, dirs);
  if (hops < 1) return 0;
  if (!walk(src, dirs, hops, routers, NULL)) return 0;
  return routers[hops] == dst && west_first(dirs, hops);
}

static const message_t *mode_message(int mode, int idx) {
  if (!model.loaded || mode < 0 || mode >= NumModes) return NULL;
  if (idx < 0 || idx >= model.mode_message_count[mode]) return NULL;
  return &model.messages[model.mode_messages[mode][idx]];
}

int ppn_model_msg_count(int mode) {
  if (!model.loaded || mode < 0 || mode >= NumModes) return 0;
  return model.mode_message_count[mode];
}

int ppn_model_msg(int mode, int idx, int field) {
  const message_t *msg = mode_message(mode, idx);
  if (!msg) return -1;
  switch (field) {
    case 0: return msg->src;
    case 1: return msg->dst;
    case 2: return msg->port;
    case 3: return msg->words;
    case 4: return msg->instant;
    case 5: return msg->delivery;
    case 6: return msg->hops;
    case 7: return msg->kind;
    case 8: return msg->hops + 1;
    case 9: return msg->paired;
    case 10: return msg->copy;
    case 11: return msg->paired ? model.messages[msg->partner].mode_index : -1;
    case 12: {
      if (!msg->paired) return 1;
      int other = model.messages[msg->partner].delivery;
      return msg->delivery < other || (msg->delivery == other && !msg->copy);
    }
    default: return -1;
  }
}

long long ppn_model_head(int mode, int idx, long long cycle) {
  const message_t *msg = mode_message(mode, idx);
  if (!msg) return 0;
  uint64_t head = (uint64_t)msg->route | (uint64_t)msg->src << 26 | (uint64_t)msg->dst << 30 |
                  (uint64_t)msg->port << 34 | ((uint64_t)cycle & 0xff) << 39 |
                  (uint64_t)mode << 47 | (uint64_t)msg->words << 50 | (uint64_t)msg->kind << 54 |
                  (uint64_t)msg->hops << 57 | (uint64_t)msg->copy << 62;
  return (long long)head;
}

void ppn_model_crc_reset(void) { crc_state = crc32(0L, Z_NULL, 0); }

void ppn_model_crc_word(long long word) {
  unsigned char bytes[8];
  for (int k = 0; k < 8; k++) bytes[k] = (unsigned char)((uint64_t)word >> (8 * k));
  crc_state = crc32(crc_state, bytes, 8);
}

int ppn_model_crc_final(void) { return (int)(uint32_t)crc_state; }

int ppn_model_pairs(int mode, int tile, int side) {
  if (!tile_ok(tile) || mode < 0 || mode >= NumModes || side < 0 || side > 1) return -1;
  return (int)(side ? model.rx_pairs[mode][tile] : model.tx_pairs[mode][tile]);
}

int ppn_model_eval_tick(void) { return model.loaded && model.has_eval ? model.eval_tick : -1; }

int ppn_model_branch_instant(int mode) {
  if (!model.loaded || mode < 0 || mode >= NumModes || !model.mode_defined[mode]) return -1;
  return model.branches[model.chain[mode][0]].instant;
}

int ppn_model_next_mode(int mode, int context) {
  if (!model.loaded || mode < 0 || mode >= NumModes || !model.mode_defined[mode]) return -1;
  for (int k = 0; k < model.chain_len[mode]; k++) {
    const branch_t *branch = &model.branches[model.chain[mode][k]];
    if ((context & branch->mask) == branch->match || k + 1 == model.chain_len[mode])
      return branch->target;
  }
  return -1;
}
