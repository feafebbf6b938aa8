#include "ppn_gen.h"

#include "ppn_model.h"
#include "ppn_stim.h"

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

enum {
  GenMeshX = 4,
  GenMeshY = 4,
  GenTiles = GenMeshX * GenMeshY,
  GenPorts = 5,
  GenMaxHops = 12,
  GenTxDelay = 3,
  GenRxDelay = 3,
  GenOmitWindow = 4,
  GenMgrA = 5,
  GenMgrB = 10,
  GenFirstInstant = 1,
  GenMaxMessages = 4096,
  GenMaxPaths = 4096,
  GenResources = 80,
  GenRouterBase = 16,
  GenLinkBase = 32
};

enum { GenData, GenSync, GenProbe, GenReport, GenDecision };

typedef struct {
  int mode;
  int kind;
  int src;
  int dst;
  int port;
  int words;
  int hops;
  int dirs[GenMaxHops];
  int instant;
  int copy;
} gen_msg_t;

typedef struct {
  int cycle;
  int mode;
  unsigned char *output;
  unsigned char *inject;
  gen_msg_t *messages;
  int count;
} plan_t;

static int gen_step(int tile, int dir) {
  int x = tile % GenMeshX;
  int y = tile / GenMeshX;
  if (dir == 0) y--;
  if (dir == 1) x++;
  if (dir == 2) y++;
  if (dir == 3) x--;
  if (x < 0 || x >= GenMeshX || y < 0 || y >= GenMeshY) return -1;
  return y * GenMeshX + x;
}

static int gen_xy(int src, int dst, int *dirs) {
  int n = 0;
  int dx = dst % GenMeshX - src % GenMeshX;
  int dy = dst / GenMeshX - src / GenMeshX;
  for (; dx > 0; dx--) dirs[n++] = 1;
  for (; dx < 0; dx++) dirs[n++] = 3;
  for (; dy > 0; dy--) dirs[n++] = 2;
  for (; dy < 0; dy++) dirs[n++] = 0;
  return n;
}

static int gen_latency(const gen_msg_t *msg) {
  return GenTxDelay + 2 * (msg->hops + 1) + (msg->words + 1) + GenRxDelay;
}

static void plan_open(plan_t *plan, int cycle) {
  memset(plan, 0, sizeof *plan);
  plan->cycle = cycle;
  plan->output = (unsigned char *)calloc((size_t)GenTiles * GenPorts * (size_t)cycle, 1);
  plan->inject = (unsigned char *)calloc((size_t)GenTiles * (size_t)cycle, 1);
  plan->messages = (gen_msg_t *)calloc(GenMaxMessages, sizeof(gen_msg_t));
}

static void plan_close(plan_t *plan) {
  free(plan->output);
  free(plan->inject);
  free(plan->messages);
}

// each new mode starts with an empty mesh
static void plan_mode(plan_t *plan, int mode) {
  plan->mode = mode;
  memset(plan->output, 0, (size_t)GenTiles * GenPorts * (size_t)plan->cycle);
  memset(plan->inject, 0, (size_t)GenTiles * (size_t)plan->cycle);
}

static int fits(const plan_t *plan, const gen_msg_t *msg, int instant, int mark) {
  int flits = msg->words + 2;
  for (int f = 0; f < flits; f++) {
    unsigned char *slot = &plan->inject[msg->src * plan->cycle + instant + f];
    if (!mark && *slot) return 0;
    if (mark) *slot = 1;
  }
  int router = msg->src;
  for (int k = 0; k <= msg->hops; k++) {
    int port = k < msg->hops ? msg->dirs[k] : 4;
    for (int f = 0; f < flits; f++) {
      int tick = instant + GenTxDelay + 2 * k + 1 + f;
      unsigned char *slot = &plan->output[(router * GenPorts + port) * plan->cycle + tick];
      if (!mark && *slot) return 0;
      if (mark) *slot = 1;
    }
    if (k < msg->hops) router = gen_step(router, msg->dirs[k]);
  }
  return 1;
}

// earliest instant in [first, last_instant] that is free and delivers by last_delivery
// tick 0 is never used, because the guardian opens a mode's first window on tick 2
static int place(plan_t *plan, gen_msg_t *msg, int first, int last_instant, int last_delivery) {
  if (first < GenFirstInstant) first = GenFirstInstant;
  for (int instant = first; instant <= last_instant; instant++) {
    if (instant + gen_latency(msg) > last_delivery) return -1;
    if (!fits(plan, msg, instant, 0)) continue;
    fits(plan, msg, instant, 1);
    msg->instant = instant;
    msg->mode = plan->mode;
    if (plan->count == GenMaxMessages) return -1;
    plan->messages[plan->count++] = *msg;
    return instant;
  }
  return -1;
}

static gen_msg_t make_msg(int kind, int src, int dst, int port, int words) {
  gen_msg_t msg;
  memset(&msg, 0, sizeof msg);
  msg.kind = kind;
  msg.src = src;
  msg.dst = dst;
  msg.port = port;
  msg.words = words;
  msg.hops = gen_xy(src, dst, msg.dirs);
  return msg;
}

static int set_dirs(gen_msg_t *msg, const char *text) {
  msg->hops = 0;
  for (const char *p = text; *p; p++) {
    const char *names = "NESW";
    msg->dirs[msg->hops++] = (int)(strchr(names, *p) - names);
  }
  return msg->hops;
}

static int fail(const char *what, const gen_msg_t *msg) {
  fprintf(stderr, "ppn_model: cannot place %s %d to %d\n", what, msg->src, msg->dst);
  return 1;
}

// text output in instant order per mode
static int compare_placed(const void *a, const void *b) {
  const gen_msg_t *x = (const gen_msg_t *)a;
  const gen_msg_t *y = (const gen_msg_t *)b;
  if (x->mode != y->mode) return x->mode - y->mode;
  if (x->instant != y->instant) return x->instant - y->instant;
  return x->src - y->src;
}

static void print_dirs(FILE *out, const gen_msg_t *msg) {
  int xy[GenMaxHops + 8];
  int n = gen_xy(msg->src, msg->dst, xy);
  if (n == msg->hops && !memcmp(xy, msg->dirs, sizeof(int) * (size_t)n)) return;
  fputc(' ', out);
  for (int k = 0; k < msg->hops; k++) fputc("NESW"[msg->dirs[k]], out);
}

static void print_mode(FILE *out, plan_t *plan, int mode) {
  fprintf(out, "\nmode %d\n", mode);
  for (int k = 0; k < plan->count; k++) {
    const gen_msg_t *msg = &plan->messages[k];
    if (msg->mode != mode) continue;
    switch (msg->kind) {
      case GenData:
        fprintf(out, "tx %d %d %d %d %d", msg->src, msg->instant, msg->dst, msg->port, msg->words);
        break;
      case GenSync:
        fprintf(out, "sync %d %d", msg->instant, msg->dst);
        break;
      case GenProbe:
        fprintf(out, "probe %d %d %d", msg->src, msg->instant, msg->dst);
        break;
      case GenReport:
        fprintf(out, "report %d %d %c", msg->src, msg->instant, msg->dst == GenMgrA ? 'a' : 'b');
        break;
      default:
        fprintf(out, "decision %c %d %d", msg->src == GenMgrA ? 'a' : 'b', msg->instant, msg->dst);
        break;
    }
    print_dirs(out, msg);
    fputc('\n', out);
  }
}

static unsigned lcg_state;

static int lcg_words(void) {
  lcg_state = lcg_state * 1103515245u + 12345u;
  return 1 + (int)((lcg_state >> 16) % 8);
}

// data rounds: round r sends tile s to s + shift[r] from TX buffer r
static const int round_shift[] = {15, 5, 10, 3, 7, 12};

static int place_rounds(plan_t *plan, int rounds, int first_round, int last_instant, int last_delivery) {
  for (int r = first_round; r < first_round + rounds; r++)
    for (int s = 0; s < GenTiles; s++) {
      int dst = (s + round_shift[r]) % GenTiles;
      gen_msg_t msg = make_msg(GenData, s, dst, r, lcg_words());
      if (place(plan, &msg, 0, last_instant, last_delivery) < 0) return fail("data", &msg);
    }
  return 0;
}

static int place_syncs(plan_t *plan, int last_instant, int last_delivery) {
  for (int t = 1; t < GenTiles; t++) {
    gen_msg_t msg = make_msg(GenSync, 0, t, 16, 2);
    if (place(plan, &msg, 0, last_instant, last_delivery) < 0) return fail("sync", &msg);
  }
  return 0;
}

static int gen_dense(FILE *out) {
  const int cycle = 256;
  const int branch = cycle - 32;
  plan_t plan;
  plan_open(&plan, cycle);
  plan_mode(&plan, 0);
  lcg_state = 1;

  // the long message first so that it gets its slot
  gen_msg_t longest = make_msg(GenData, 0, 15, 15, 8);
  int status = place(&plan, &longest, 0, branch - 1, cycle - GenOmitWindow - 1) < 0;
  if (!status) status = place_syncs(&plan, branch - 1, cycle - GenOmitWindow - 1);
  if (!status) status = place_rounds(&plan, 6, 0, branch - 1, cycle - GenOmitWindow - 1);
  if (!status) {
    fprintf(out, "# generated by \"ppn_model gen-dense\" from dv/model/ppn_gen.c, do not edit\n");
    fprintf(out, "# every tile sends and receives six data messages, tile 0 also sends the syncs\n");
    fprintf(out, "# and an eight-word message to tile 15 over seven routers\n");
    fprintf(out, "cycle %d\n", cycle);
    qsort(plan.messages, (size_t)plan.count, sizeof(gen_msg_t), compare_placed);
    print_mode(out, &plan, 0);
  }
  plan_close(&plan);
  return status;
}

static int gen_detour(FILE *out) {
  const int cycle = 256;
  const int branch = cycle - 32;
  plan_t plan;
  plan_open(&plan, cycle);
  plan_mode(&plan, 0);

  gen_msg_t detour = make_msg(GenData, 0, 15, 0, 8);
  set_dirs(&detour, "EEESWWWSEEES");
  int status = place(&plan, &detour, 0, branch - 1, cycle - GenOmitWindow - 1) < 0;
  if (!status) status = place_syncs(&plan, branch - 1, cycle - GenOmitWindow - 1);
  if (!status) {
    fprintf(out, "# generated by \"ppn_model gen-detour\" from dv/model/ppn_gen.c, do not edit\n");
    fprintf(out, "# a twelve-hop detour from tile 0 to tile 15 and a twelve-hop west-first BE route\n");
    fprintf(out, "cycle %d\n", cycle);
    fprintf(out, "beroute 15 7 WWWNNESENNES\n");
    qsort(plan.messages, (size_t)plan.count, sizeof(gen_msg_t), compare_placed);
    print_mode(out, &plan, 0);
  }
  plan_close(&plan);
  return status;
}

// simple paths by depth-first search, shortest first
typedef struct {
  int hops;
  int dirs[GenMaxHops];
  int routers[GenMaxHops + 1];
} path_t;

static path_t *path_list;
static int path_count;

static void search(int tile, int dst, int depth, int limit, path_t *current, unsigned visited) {
  if (tile == dst) {
    if (path_count < GenMaxPaths) path_list[path_count++] = *current;
    return;
  }
  if (depth == limit) return;
  for (int dir = 0; dir < 4; dir++) {
    int next = gen_step(tile, dir);
    if (next < 0 || (visited >> next & 1)) continue;
    if (depth && ((dir - current->dirs[depth - 1]) & 3) == 2) continue;
    current->dirs[depth] = dir;
    current->routers[depth + 1] = next;
    current->hops = depth + 1;
    search(next, dst, depth + 1, limit, current, visited | 1u << next);
  }
}

static int compare_path(const void *a, const void *b) {
  return ((const path_t *)a)->hops - ((const path_t *)b)->hops;
}

static int find_paths(int src, int dst, path_t *out, int cap) {
  path_t current;
  memset(&current, 0, sizeof current);
  current.routers[0] = src;
  path_list = out;
  path_count = 0;
  int span = abs(src % GenMeshX - dst % GenMeshX) + abs(src / GenMeshX - dst / GenMeshX);
  search(src, dst, 0, span + 4 < GenMaxHops ? span + 4 : GenMaxHops, &current, 1u << src);
  (void)cap;
  qsort(out, (size_t)path_count, sizeof(path_t), compare_path);
  return path_count;
}

static int disjoint(const path_t *a, const path_t *b, int shared) {
  for (int i = 0; i <= a->hops; i++)
    for (int j = 0; j <= b->hops; j++)
      if (a->routers[i] == b->routers[j] && a->routers[i] != shared) return 0;
  return 1;
}

// resources a mode keeps clear of, by resource id; NULL for none
typedef struct {
  unsigned char res[GenResources];
} avoid_t;

// the link that leaves a tile in a direction
static int gen_link(int tile, int dir) {
  int x = tile % GenMeshX;
  int y = tile / GenMeshX;
  int vertical = GenLinkBase + 2 * (GenMeshX - 1) * GenMeshY;
  if (dir == 1) return GenLinkBase + 2 * ((GenMeshX - 1) * y + x);
  if (dir == 3) return GenLinkBase + 2 * ((GenMeshX - 1) * y + x - 1) + 1;
  if (dir == 2) return vertical + 2 * (GenMeshX * y + x);
  return vertical + 2 * (GenMeshX * (y - 1) + x) + 1;
}

// a path may end or start at an avoided router, which is how copies to and from a fenced router's tile are kept
static int path_clear(const path_t *path, const avoid_t *avoid) {
  if (!avoid) return 1;
  int src = path->routers[0];
  int dst = path->routers[path->hops];
  for (int k = 0; k <= path->hops; k++) {
    int router = path->routers[k];
    if (avoid->res[GenRouterBase + router] && router != src && router != dst) return 0;
    if (k < path->hops && avoid->res[gen_link(router, path->dirs[k])]) return 0;
  }
  return 1;
}

// shortest pair of copies that share only the router of tile "shared"
static int pick_pair(int src_a, int dst_a, int src_b, int dst_b, int shared, const avoid_t *avoid, path_t *first,
                     path_t *second) {
  path_t *list_a = (path_t *)malloc(sizeof(path_t) * GenMaxPaths);
  path_t *list_b = (path_t *)malloc(sizeof(path_t) * GenMaxPaths);
  int count_a = find_paths(src_a, dst_a, list_a, GenMaxPaths);
  int count_b = find_paths(src_b, dst_b, list_b, GenMaxPaths);
  int best = -1;
  for (int i = 0; i < count_a; i++)
    for (int j = 0; j < count_b; j++) {
      int total = list_a[i].hops + list_b[j].hops;
      if ((best < 0 || total < best) && disjoint(&list_a[i], &list_b[j], shared) && path_clear(&list_a[i], avoid) &&
          path_clear(&list_b[j], avoid)) {
        best = total;
        *first = list_a[i];
        *second = list_b[j];
      }
    }
  free(list_a);
  free(list_b);
  return best >= 0;
}

static void use_path(gen_msg_t *msg, const path_t *path) {
  msg->hops = path->hops;
  memcpy(msg->dirs, path->dirs, sizeof msg->dirs);
}

// reports, eval tick and decisions of one mode
static int place_agreement(plan_t *plan, int branch, int late_eval, int shared_route, int shared_decision,
                           int missing_decision, int *eval, int *first_decision) {
  int last_report = 0;
  for (int t = 0; t < GenTiles; t++) {
    gen_msg_t to_a = make_msg(GenReport, t, GenMgrA, 18, 8);
    gen_msg_t to_b = make_msg(GenReport, t, GenMgrB, 18, 8);
    path_t first, second;
    int pair = t != GenMgrA && t != GenMgrB && !(shared_route && t == 0);
    if (pair) {
      if (!pick_pair(t, GenMgrA, t, GenMgrB, t, NULL, &first, &second)) return fail("report pair", &to_a);
      use_path(&to_a, &first);
      use_path(&to_b, &second);
    }
    if (t != GenMgrA) {
      int instant = place(plan, &to_a, 0, branch - 1, branch);
      if (instant < 0) return fail("report", &to_a);
      if (instant + gen_latency(&to_a) > last_report) last_report = instant + gen_latency(&to_a);
    }
    if (t != GenMgrB) {
      int instant = place(plan, &to_b, 0, branch - 1, branch);
      if (instant < 0) return fail("report", &to_b);
      if (instant + gen_latency(&to_b) > last_report) last_report = instant + gen_latency(&to_b);
    }
  }
  *eval = late_eval ? last_report : last_report + 1;
  *first_decision = branch;
  for (int t = 0; t < GenTiles; t++) {
    gen_msg_t from_a = make_msg(GenDecision, GenMgrA, t, 19, 2);
    gen_msg_t from_b = make_msg(GenDecision, GenMgrB, t, 19, 2);
    path_t first, second;
    if (t != GenMgrA && t != GenMgrB && !(shared_decision && t == 1)) {
      if (!pick_pair(GenMgrA, t, GenMgrB, t, t, NULL, &first, &second)) return fail("decision pair", &from_a);
      use_path(&from_a, &first);
      use_path(&from_b, &second);
    }
    if (t != GenMgrA) {
      int instant = place(plan, &from_a, *eval + 1, branch - 1, branch - 1);
      if (instant < 0) return fail("decision", &from_a);
      if (instant < *first_decision) *first_decision = instant;
    }
    if (t != GenMgrB && !(missing_decision && t == 3)) {
      int instant = place(plan, &from_b, *eval + 1, branch - 1, branch - 1);
      if (instant < 0) return fail("decision", &from_b);
      if (instant < *first_decision) *first_decision = instant;
    }
  }
  return 0;
}

static int gen_agree(FILE *out, const char *variant) {
  const int cycle = 640;
  const int branch = cycle - 40;
  int late_eval = variant && !strcmp(variant, "late-eval");
  int shared_route = variant && !strcmp(variant, "shared-route");
  int shared_decision = variant && !strcmp(variant, "shared-decision");
  int eval_after = variant && !strcmp(variant, "eval-after-decision");
  int missing = variant && !strcmp(variant, "missing-decision");
  if (variant && !late_eval && !shared_route && !shared_decision && !eval_after && !missing) {
    fprintf(stderr, "ppn_model: unknown gen-agree variant '%s'\n", variant);
    return 1;
  }
  plan_t plan;
  plan_open(&plan, cycle);
  lcg_state = 7;
  int eval[2] = {0, 0};
  int first_decision[2] = {0, 0};
  int status = 0;
  for (int mode = 0; mode < 2 && !status; mode++) {
    plan_mode(&plan, mode);
    status = place_agreement(&plan, branch, late_eval, shared_route, shared_decision, missing,
                             &eval[mode],
                             &first_decision[mode]);
    if (!status) status = place_syncs(&plan, branch - 1, cycle - GenOmitWindow - 1);
    if (!status) status = place_rounds(&plan, 2, 2 * mode, branch - 1, cycle - GenOmitWindow - 1);
  }
  if (!status) {
    int tick = eval[0] > eval[1] ? eval[0] : eval[1];
    if (eval_after) tick = first_decision[0] > first_decision[1] ? first_decision[0] : first_decision[1];
    fprintf(out, "# generated by \"ppn_model gen-agree%s%s\" from dv/model/ppn_gen.c, do not edit\n",
            variant ? " " : "", variant ? variant : "");
    fprintf(out, "# reports and decisions over disjoint routes in two modes, event bit 0 selects mode 1\n");
    if (late_eval) fprintf(out, "# the eval tick is the last report's delivery tick, which rule 5 refuses\n");
    if (shared_route) fprintf(out, "# both report copies of tile 0 go by XY and share router 1, which rule 6 refuses\n");
    if (missing) fprintf(out, "# tile 3 gets no decision copy from attachment B, which rule 5 refuses\n");
    if (eval_after)
      fprintf(out, "# the eval tick is a first decision instant, which rule 5 refuses\n");
    if (shared_decision)
      fprintf(out, "# both decision copies to tile 1 go by XY and share router 5, which rule 6 refuses\n");
    fprintf(out, "cycle %d\n", cycle);
    fprintf(out, "eval %d\n", tick);
    qsort(plan.messages, (size_t)plan.count, sizeof(gen_msg_t), compare_placed);
    for (int mode = 0; mode < 2; mode++) {
      print_mode(out, &plan, mode);
      fprintf(out, "branch %d 0x01 0x01 1\n", branch);
      fprintf(out, "branch %d 0x00 0x00 0\n", branch);
    }
  }
  plan_close(&plan);
  return status;
}

// fault sweep image: reports, decisions, syncs and all-pairs probes in the shortest cycle found
enum {
  SweepPlanTicks = 1024,
  SweepSlack = 2,
  SweepQuiet = 90,
  SweepBranchTail = 32,
  SweepEndSlack = 6
};

typedef struct {
  gen_msg_t msg;
  int latency;
} sweep_copy_t;

static int compare_copy(const void *a, const void *b) {
  const sweep_copy_t *x = (const sweep_copy_t *)a;
  const sweep_copy_t *y = (const sweep_copy_t *)b;
  if (x->latency != y->latency) return y->latency - x->latency;
  if (x->msg.dst != y->msg.dst) return x->msg.dst - y->msg.dst;
  return x->msg.src - y->msg.src;
}

// reports and decisions over disjoint pairs, reports shortest first and decisions longest first
static int sweep_pairs(sweep_copy_t *reports, int *report_count, sweep_copy_t *decisions, int *decision_count) {
  *report_count = 0;
  *decision_count = 0;
  for (int t = 0; t < GenTiles; t++) {
    path_t first, second;
    gen_msg_t to_a = make_msg(GenReport, t, GenMgrA, 18, 8);
    gen_msg_t to_b = make_msg(GenReport, t, GenMgrB, 18, 8);
    gen_msg_t from_a = make_msg(GenDecision, GenMgrA, t, 19, 2);
    gen_msg_t from_b = make_msg(GenDecision, GenMgrB, t, 19, 2);
    if (t != GenMgrA && t != GenMgrB) {
      if (!pick_pair(t, GenMgrA, t, GenMgrB, t, NULL, &first, &second)) return fail("report pair", &to_a);
      use_path(&to_a, &first);
      use_path(&to_b, &second);
      if (!pick_pair(GenMgrA, t, GenMgrB, t, t, NULL, &first, &second)) return fail("decision pair", &from_a);
      use_path(&from_a, &first);
      use_path(&from_b, &second);
    }
    if (t != GenMgrA) {
      reports[(*report_count)++].msg = to_a;
      decisions[(*decision_count)++].msg = from_a;
    }
    if (t != GenMgrB) {
      reports[(*report_count)++].msg = to_b;
      decisions[(*decision_count)++].msg = from_b;
    }
  }
  for (int k = 0; k < *report_count; k++) reports[k].latency = -gen_latency(&reports[k].msg);
  for (int k = 0; k < *decision_count; k++) decisions[k].latency = gen_latency(&decisions[k].msg);
  qsort(reports, (size_t)*report_count, sizeof(sweep_copy_t), compare_copy);
  qsort(decisions, (size_t)*decision_count, sizeof(sweep_copy_t), compare_copy);
  return 0;
}

// ticks of a message's flits on its destination's eject output
static int eject_tick(const gen_msg_t *msg, int instant) { return instant + GenTxDelay + 2 * msg->hops + 1; }

// a decision copy keeps an idle tick between its flits and the other copy's at the tile, so that one
// faulty flit on the eject output cannot take both copies
static int place_apart(plan_t *plan, gen_msg_t *msg, int first, int last, int *eject_first, int *eject_last) {
  int dst = msg->dst;
  for (int instant = first; instant <= last; instant++) {
    if (instant + gen_latency(msg) > last) return -1;
    int head = eject_tick(msg, instant);
    int tail = head + msg->words + 1;
    if (eject_first[dst] >= 0 && tail + 1 >= eject_first[dst] && head <= eject_last[dst] + 1) continue;
    if (!fits(plan, msg, instant, 0)) continue;
    if (place(plan, msg, instant, instant, last) != instant) return -1;
    eject_first[dst] = head;
    eject_last[dst] = tail;
    return instant;
  }
  return -1;
}

// one attempt with the branch instant held back by extra ticks; the cycle length, or -1
static int sweep_attempt(plan_t *plan, int extra, int *eval_out, int *branch_out) {
  sweep_copy_t reports[32];
  sweep_copy_t decisions[32];
  int report_count, decision_count;
  plan_mode(plan, 0);
  plan->count = 0;
  if (sweep_pairs(reports, &report_count, decisions, &decision_count)) return -1;

  int last_report = 0;
  for (int k = 0; k < report_count; k++) {
    int instant = place(plan, &reports[k].msg, 0, SweepPlanTicks / 2, SweepPlanTicks / 2);
    if (instant < 0) {
      fail("report", &reports[k].msg);
      return -1;
    }
    int delivery = instant + gen_latency(&reports[k].msg);
    if (delivery > last_report) last_report = delivery;
  }

  // a copy one tick late must still be taken, and the fence lands after the last flit
  int eval = last_report + SweepSlack;
  int quiet = eval + SweepQuiet;
  int last_decision = 0;
  int eject_first[GenTiles], eject_last[GenTiles];
  for (int t = 0; t < GenTiles; t++) eject_first[t] = eject_last[t] = -1;
  for (int k = 0; k < decision_count; k++) {
    int instant = place_apart(plan, &decisions[k].msg, eval + 1, quiet, eject_first, eject_last);
    if (instant < 0) {
      fail("decision", &decisions[k].msg);
      return -1;
    }
    int delivery = instant + gen_latency(&decisions[k].msg);
    if (delivery > last_decision) last_decision = delivery;
  }
  int branch = last_decision + SweepSlack + extra;
  int cycle = branch + SweepBranchTail;
  if (cycle < eval + 98) cycle = eval + 98;
  int last_delivery = cycle - SweepEndSlack < quiet ? cycle - SweepEndSlack : quiet;

  for (int t = 1; t < GenTiles; t++) {
    gen_msg_t sync = make_msg(GenSync, 0, t, 16, 2);
    if (place(plan, &sync, 0, branch - 1, last_delivery) < 0) return -1;
  }
  for (int shift = 1; shift < GenTiles; shift++)
    for (int s = 0; s < GenTiles; s++) {
      gen_msg_t probe = make_msg(GenProbe, s, (s + shift) % GenTiles, 17, 1);
      if (place(plan, &probe, 0, branch - 1, last_delivery) < 0) return -1;
    }
  *eval_out = eval;
  *branch_out = branch;
  return cycle;
}

static int gen_sweep(FILE *out) {
  plan_t plan;
  plan_open(&plan, SweepPlanTicks);
  int cycle = -1;
  int eval = 0;
  int branch = 0;
  for (int extra = 0; extra < 256 && cycle < 0; extra++) cycle = sweep_attempt(&plan, extra, &eval, &branch);
  if (cycle < 0) {
    plan_close(&plan);
    return 1;
  }
  fprintf(out, "# generated by \"ppn_model gen-sweep\" from dv/model/ppn_gen.c, do not edit\n");
  fprintf(out, "# fault sweep image: per-cycle syncs, two report and two decision copies per tile over\n");
  fprintf(out, "# disjoint routes, and a one-word probe on the XY route between every ordered pair of tiles\n");
  fprintf(out, "cycle %d\n", cycle);
  fprintf(out, "eval %d\n", eval);
  qsort(plan.messages, (size_t)plan.count, sizeof(gen_msg_t), compare_placed);
  print_mode(out, &plan, 0);
  fprintf(out, "branch %d 0x00 0x00 0\n", branch);
  plan_close(&plan);
  return 0;
}

// agreement and detour image: seven modes with one branch chain on slack, power and fault event bits
enum {
  ModesCycle = 320,
  ModesChain = 7,
  ModesBranch = ModesCycle - 16 - 4 * ModesChain,
  ModesCount = 7,
  ModesEvalSlack = 2,
  ModesLinkMode = 4,
  ModesRouterMode = 5
};

// no message of any mode uses the spare link 13>14, so a fence on it only raises its fault event
static const int modes_spare_link = 52;
static const int modes_detour_link = 34;
static const int modes_detour_router = 6;

typedef struct {
  const char *name;
  int probes;
  int rounds;
  int round[3];
} modes_plan_t;

static const modes_plan_t modes_plan[ModesCount] = {
    {"base", 1, 2, {0, 1, 0}},          {"slack", 0, 3, {2, 3, 4}},
    {"power", 0, 1, {5, 0, 0}},         {"slack and power", 0, 2, {1, 4, 0}},
    {"link detour", 0, 2, {0, 1, 0}},   {"router detour", 0, 2, {0, 1, 0}},
    {"spare fault", 0, 2, {3, 5, 0}},
};

static const struct {
  int mask;
  int match;
  int target;
} modes_chain[ModesChain] = {
    {0x10, 0x10, 4}, {0x20, 0x20, 5}, {0x40, 0x40, 6}, {0x03, 0x03, 3},
    {0x03, 0x01, 1}, {0x03, 0x02, 2}, {0x00, 0x00, 0},
};

static void path_of(const gen_msg_t *msg, path_t *path) {
  memset(path, 0, sizeof *path);
  path->hops = msg->hops;
  path->routers[0] = msg->src;
  for (int k = 0; k < msg->hops; k++) {
    path->dirs[k] = msg->dirs[k];
    path->routers[k + 1] = gen_step(path->routers[k], msg->dirs[k]);
  }
}

// XY where it is clear, else the shortest clear path
static int route_clear(gen_msg_t *msg, const avoid_t *avoid) {
  path_t path;
  path_of(msg, &path);
  if (path_clear(&path, avoid)) return 1;
  path_t *list = (path_t *)malloc(sizeof(path_t) * GenMaxPaths);
  int count = find_paths(msg->src, msg->dst, list, GenMaxPaths);
  int found = 0;
  for (int k = 0; k < count && !found; k++)
    if (path_clear(&list[k], avoid)) {
      use_path(msg, &list[k]);
      found = 1;
    }
  free(list);
  return found;
}

// the eight-mode image walks up one mode per decision while slack is set and has no detours
enum { EightCount = 8 };

static const modes_plan_t eight_plan[EightCount] = {
    {"base", 0, 2, {0, 1, 0}},   {"step 1", 0, 2, {1, 2, 0}}, {"step 2", 0, 2, {2, 3, 0}},
    {"step 3", 0, 2, {3, 4, 0}}, {"step 4", 0, 2, {4, 5, 0}}, {"step 5", 0, 2, {5, 0, 0}},
    {"step 6", 0, 3, {0, 2, 4}}, {"top", 0, 3, {1, 3, 5}},
};

static const modes_plan_t *modes_table = modes_plan;
static int modes_detours = 1;

static void modes_avoid(int mode, avoid_t *avoid) {
  memset(avoid, 0, sizeof *avoid);
  if (!modes_detours) return;
  avoid->res[modes_spare_link] = 1;
  if (mode == ModesLinkMode) avoid->res[modes_detour_link] = 1;
  if (mode == ModesRouterMode) avoid->res[GenRouterBase + modes_detour_router] = 1;
}

// the tile behind a fenced router sends and receives nothing but its own copies, which are lost
static int modes_silent(int mode, int tile) {
  return modes_detours && mode == ModesRouterMode && tile == modes_detour_router;
}

// report copies shortest first; the latest delivery, or -1
static int modes_reports(plan_t *plan, const avoid_t *avoid, int first, int last_tick) {
  sweep_copy_t reports[32];
  int count = 0;
  int last = 0;
  for (int t = 0; t < GenTiles; t++) {
    path_t first, second;
    gen_msg_t to_a = make_msg(GenReport, t, GenMgrA, 18, 8);
    gen_msg_t to_b = make_msg(GenReport, t, GenMgrB, 18, 8);
    if (t != GenMgrA && t != GenMgrB) {
      if (!pick_pair(t, GenMgrA, t, GenMgrB, t, avoid, &first, &second)) {
        fail("report pair", &to_a);
        return -1;
      }
      use_path(&to_a, &first);
      use_path(&to_b, &second);
    } else if (!route_clear(t == GenMgrA ? &to_b : &to_a, avoid)) {
      fail("report", &to_a);
      return -1;
    }
    if (t != GenMgrA) reports[count++].msg = to_a;
    if (t != GenMgrB) reports[count++].msg = to_b;
  }
  for (int k = 0; k < count; k++) reports[k].latency = -gen_latency(&reports[k].msg);
  qsort(reports, (size_t)count, sizeof(sweep_copy_t), compare_copy);
  for (int k = 0; k < count; k++) {
    int instant = place(plan, &reports[k].msg, first, last_tick, last_tick);
    if (instant < 0) {
      fail("report", &reports[k].msg);
      return -1;
    }
    if (instant + gen_latency(&reports[k].msg) > last) last = instant + gen_latency(&reports[k].msg);
  }
  return last;
}

// decision copies longest first, after the eval tick
static int modes_decisions(plan_t *plan, const avoid_t *avoid, int eval, int last) {
  sweep_copy_t decisions[32];
  int count = 0;
  for (int t = 0; t < GenTiles; t++) {
    path_t first, second;
    gen_msg_t from_a = make_msg(GenDecision, GenMgrA, t, 19, 2);
    gen_msg_t from_b = make_msg(GenDecision, GenMgrB, t, 19, 2);
    if (t != GenMgrA && t != GenMgrB) {
      if (!pick_pair(GenMgrA, t, GenMgrB, t, t, avoid, &first, &second)) return fail("decision pair", &from_a);
      use_path(&from_a, &first);
      use_path(&from_b, &second);
    } else if (!route_clear(t == GenMgrA ? &from_b : &from_a, avoid)) {
      return fail("decision", &from_a);
    }
    if (t != GenMgrA) decisions[count++].msg = from_a;
    if (t != GenMgrB) decisions[count++].msg = from_b;
  }
  for (int k = 0; k < count; k++) decisions[k].latency = gen_latency(&decisions[k].msg);
  qsort(decisions, (size_t)count, sizeof(sweep_copy_t), compare_copy);
  for (int k = 0; k < count; k++)
    if (place(plan, &decisions[k].msg, eval + 1, last, last) < 0) return fail("decision", &decisions[k].msg);
  return 0;
}

static int modes_mode(plan_t *plan, int mode, int eval) {
  const modes_plan_t *info = &modes_table[mode];
  const int last_delivery = ModesCycle - GenOmitWindow - 1;
  avoid_t avoid;
  modes_avoid(mode, &avoid);
  plan_mode(plan, mode);
  if (modes_reports(plan, &avoid, 0, ModesBranch - 1) < 0) return 1;
  if (modes_decisions(plan, &avoid, eval, ModesBranch - 1)) return 1;

  for (int t = 1; t < GenTiles; t++) {
    gen_msg_t sync = make_msg(GenSync, 0, t, 16, 2);
    if (modes_silent(mode, t)) continue;
    if (!route_clear(&sync, &avoid) || place(plan, &sync, 0, ModesBranch - 1, last_delivery) < 0)
      return fail("sync", &sync);
  }
  if (info->probes)
    for (int shift = 1; shift < GenTiles; shift++)
      for (int s = 0; s < GenTiles; s++) {
        gen_msg_t probe = make_msg(GenProbe, s, (s + shift) % GenTiles, 17, 1);
        if (!route_clear(&probe, &avoid) || place(plan, &probe, 0, ModesBranch - 1, last_delivery) < 0)
          return fail("probe", &probe);
      }
  for (int r = 0; r < info->rounds; r++)
    for (int s = 0; s < GenTiles; s++) {
      int round = info->round[r];
      int dst = (s + round_shift[round]) % GenTiles;
      gen_msg_t msg = make_msg(GenData, s, dst, round, lcg_words());
      if (modes_silent(mode, s) || modes_silent(mode, dst)) continue;
      if (!route_clear(&msg, &avoid) || place(plan, &msg, 0, ModesBranch - 1, last_delivery) < 0)
        return fail("data", &msg);
    }
  return 0;
}

// the eval tick follows the latest report of every mode; 0 when the modes are placed, or 1
static int modes_place(plan_t *plan, int count, int *eval_out) {
  int eval = 0;
  for (int mode = 0; mode < count; mode++) {
    avoid_t avoid;
    modes_avoid(mode, &avoid);
    plan_mode(plan, mode);
    int last = modes_reports(plan, &avoid, 0, ModesBranch - 1);
    if (last < 0) return 1;
    if (last + ModesEvalSlack > eval) eval = last + ModesEvalSlack;
  }
  plan->count = 0;
  lcg_state = 11;
  int status = 0;
  for (int mode = 0; mode < count && !status; mode++) status = modes_mode(plan, mode, eval);
  *eval_out = eval;
  return status;
}

static int gen_eight(FILE *out) {
  plan_t plan;
  int eval = 0;
  plan_open(&plan, ModesCycle);
  modes_table = eight_plan;
  modes_detours = 0;
  int status = modes_place(&plan, EightCount, &eval);
  modes_table = modes_plan;
  modes_detours = 1;
  if (!status) {
    fprintf(out, "# generated by \"ppn_model gen-eight\" from dv/model/ppn_gen.c, do not edit\n");
    fprintf(out, "# eight modes, each with reports, decisions, syncs and its own data rounds\n");
    fprintf(out, "# context bit 0 (slack) moves the network up one mode per decision, to mode 7 at most;\n");
    fprintf(out, "# a decision without it returns to mode 0\n");
    fprintf(out, "cycle %d\n", ModesCycle);
    fprintf(out, "eval %d\n", eval);
    qsort(plan.messages, (size_t)plan.count, sizeof(gen_msg_t), compare_placed);
    for (int mode = 0; mode < EightCount; mode++) {
      print_mode(out, &plan, mode);
      fprintf(out, "branch %d 0x01 0x01 %d\n", ModesBranch, mode + 1 < EightCount ? mode + 1 : mode);
      fprintf(out, "branch %d 0x00 0x00 0\n", ModesBranch);
    }
  }
  plan_close(&plan);
  return status;
}

static int gen_modes(FILE *out) {
  plan_t plan;
  plan_open(&plan, ModesCycle);

  // the eval tick follows the latest report of every mode
  int eval = 0;
  for (int mode = 0; mode < ModesCount; mode++) {
    avoid_t avoid;
    modes_avoid(mode, &avoid);
    plan_mode(&plan, mode);
    int last = modes_reports(&plan, &avoid, 0, ModesBranch - 1);
    if (last < 0) {
      plan_close(&plan);
      return 1;
    }
    if (last + ModesEvalSlack > eval) eval = last + ModesEvalSlack;
  }
  plan.count = 0;

  lcg_state = 11;
  int status = 0;
  for (int mode = 0; mode < ModesCount && !status; mode++) status = modes_mode(&plan, mode, eval);
  if (!status) {
    fprintf(out, "# generated by \"ppn_model gen-modes\" from dv/model/ppn_gen.c, do not edit\n");
    fprintf(out, "# seven modes, each with reports, decisions and syncs; probes between every pair in mode 0\n");
    fprintf(out, "# context bits: 0 slack, 1 power, 4 fault on link %d, 5 fault on router %d, 6 spare link %d\n",
            modes_detour_link, modes_detour_router, modes_spare_link);
    fprintf(out, "# modes:");
    for (int mode = 0; mode < ModesCount; mode++) fprintf(out, "%s %d %s", mode ? "," : "", mode, modes_plan[mode].name);
    fprintf(out, "\n# mode 4 keeps off link %d, mode 5 off router %d; no mode uses link %d\n", modes_detour_link,
            modes_detour_router, modes_spare_link);
    fprintf(out, "cycle %d\n", ModesCycle);
    fprintf(out, "eval %d\n", eval);
    qsort(plan.messages, (size_t)plan.count, sizeof(gen_msg_t), compare_placed);
    for (int mode = 0; mode < ModesCount; mode++) {
      print_mode(out, &plan, mode);
      for (int k = 0; k < ModesChain; k++)
        fprintf(out, "branch %d 0x%02x 0x%02x %d\n", ModesBranch, modes_chain[k].mask, modes_chain[k].match,
                modes_chain[k].target);
    }
  }
  plan_close(&plan);
  return status;
}

// replicated messages: every tile sends a pair from buffer 6, and mode 1 keeps off link 0>1
enum {
  ReplicaCycle = 352,
  ReplicaBranch = ReplicaCycle - 32,
  ReplicaModes = 2,
  ReplicaBuffer = 6,
  ReplicaLongBuffer = 7,
  ReplicaShift = 5,
  ReplicaTwice = 3,
  ReplicaMaxGap = 40,
  ReplicaFencedLink = 32,
  ReplicaPairs = 64,
  ReplicaAttempts = 400
};

// a pair that source rule 13 refused is placed again from a later instant
typedef struct {
  int mode;
  int src;
  int n;
  int first;
  int placed;
} replica_pair_t;

static replica_pair_t replica_pairs[ReplicaPairs];
static int replica_pair_count;

static replica_pair_t *replica_pair(int mode, int src, int n) {
  for (int k = 0; k < replica_pair_count; k++) {
    replica_pair_t *pair = &replica_pairs[k];
    if (pair->mode == mode && pair->src == src && pair->n == n) return pair;
  }
  replica_pair_t *pair = &replica_pairs[replica_pair_count < ReplicaPairs ? replica_pair_count++ : 0];
  memset(pair, 0, sizeof *pair);
  pair->mode = mode;
  pair->src = src;
  pair->n = n;
  return pair;
}

// a copy keeps one idle tick before and after its flits on every output it uses (2 marks an idle tick)
static int copy_fits(const plan_t *plan, const gen_msg_t *msg, int instant, int mark) {
  int flits = msg->words + 2;
  for (int f = 0; f < flits; f++) {
    unsigned char *slot = &plan->inject[msg->src * plan->cycle + instant + f];
    if (!mark && *slot) return 0;
    if (mark) *slot = 1;
  }
  int router = msg->src;
  for (int k = 0; k <= msg->hops; k++) {
    int port = k < msg->hops ? msg->dirs[k] : 4;
    unsigned char *row = &plan->output[(router * GenPorts + port) * plan->cycle];
    int first = instant + GenTxDelay + 2 * k + 1;
    for (int tick = first - 1; tick <= first + flits; tick++) {
      int flit = tick >= first && tick < first + flits;
      if (tick < 0 || tick >= plan->cycle) {
        if (flit) return 0;
        continue;
      }
      if (mark)
        row[tick] = flit ? 1 : row[tick] ? row[tick] : 2;
      else if (flit ? row[tick] != 0 : row[tick] == 1)
        return 0;
    }
    if (k < msg->hops) router = gen_step(router, msg->dirs[k]);
  }
  return 1;
}

static void push_placed(plan_t *plan, gen_msg_t *msg, int instant) {
  msg->instant = instant;
  msg->mode = plan->mode;
  if (plan->count < GenMaxMessages) plan->messages[plan->count++] = *msg;
}

// source rule 13 for a new pair among the messages placed so far, at the resources of its two routes
static int pair_safe(plan_t *plan, const gen_msg_t *a, const gen_msg_t *b) {
  FILE *text = tmpfile();
  if (!text) return 0;
  fprintf(text, "cycle %d\nmode 0\n", plan->cycle);
  print_mode(text, plan, plan->mode);
  for (int k = 0; k < plan->count; k++) {
    const gen_msg_t *msg = &plan->messages[k];
    if (msg->mode != plan->mode || !msg->copy) continue;
    fprintf(text, "mark %d tx %d\nmark %d rx %d\n", msg->src, msg->port, msg->dst, msg->port);
  }
  rewind(text);
  model_fault_rule(0);
  int rule = model_load_stream(text);
  model_fault_rule(1);
  fclose(text);
  if (rule) return 0;
  uint64_t only[2] = {0, 0};
  const gen_msg_t *copies[2] = {a, b};
  for (int c = 0; c < 2; c++) {
    int router = copies[c]->src;
    only[0] |= 1ull << (GenRouterBase + router);
    for (int k = 0; k < copies[c]->hops; k++) {
      int link = gen_link(router, copies[c]->dirs[k]);
      router = gen_step(router, copies[c]->dirs[k]);
      only[link >> 6] |= 1ull << (link & 63);
      only[(GenRouterBase + router) >> 6] |= 1ull << ((GenRouterBase + router) & 63);
    }
  }
  int pair, kind, site;
  return !stim_rule13(plan->mode, only, &pair, &kind, &site);
}

// copy B follows copy A in the tile's TX list with nothing between; exact asks for one idle injection tick
static int place_pair(plan_t *plan, gen_msg_t *a, gen_msg_t *b, int n, int last_instant, int last_delivery,
                      int exact) {
  replica_pair_t *pair = replica_pair(plan->mode, a->src, n);
  size_t output_size = (size_t)GenTiles * GenPorts * (size_t)plan->cycle;
  size_t inject_size = (size_t)GenTiles * (size_t)plan->cycle;
  unsigned char *saved = (unsigned char *)malloc(2 * (output_size + inject_size));
  unsigned char *with_a = saved + output_size + inject_size;
  int flits = a->words + 2;
  int placed = 0;
  a->copy = 1;
  b->copy = 2;
  for (int ia = pair->first > GenFirstInstant ? pair->first : GenFirstInstant; ia <= last_instant && !placed; ia++) {
    if (ia + gen_latency(a) > last_delivery) break;
    if (!copy_fits(plan, a, ia, 0)) continue;
    memcpy(saved, plan->output, output_size);
    memcpy(saved + output_size, plan->inject, inject_size);
    copy_fits(plan, a, ia, 1);
    memcpy(with_a, plan->output, output_size);
    memcpy(with_a + output_size, plan->inject, inject_size);
    int last_b = exact ? ia + flits + 1 : ia + flits + ReplicaMaxGap;
    for (int ib = exact ? last_b : ia + flits; ib <= last_b && ib <= last_instant && !placed; ib++) {
      if (ib + gen_latency(b) > last_delivery) break;
      if (plan->inject[a->src * plan->cycle + ib - 1] && ib > ia + flits) break;
      if (!copy_fits(plan, b, ib, 0)) continue;
      for (int tick = ia + flits; tick < ib; tick++) plan->inject[a->src * plan->cycle + tick] = 1;
      copy_fits(plan, b, ib, 1);
      push_placed(plan, a, ia);
      push_placed(plan, b, ib);
      if (pair_safe(plan, a, b)) {
        pair->placed = ia;
        placed = 1;
        break;
      }
      plan->count -= 2;
      memcpy(plan->output, with_a, output_size);
      memcpy(plan->inject, with_a + output_size, inject_size);
    }
    if (!placed) {
      memcpy(plan->output, saved, output_size);
      memcpy(plan->inject, saved + output_size, inject_size);
    }
  }
  free(saved);
  return placed ? 0 : fail("pair", a);
}

// shortest two clear paths that share no router but the end routers
static int pick_copies(int src, int dst, const avoid_t *avoid, gen_msg_t *a, gen_msg_t *b) {
  path_t *list = (path_t *)malloc(sizeof(path_t) * GenMaxPaths);
  int count = find_paths(src, dst, list, GenMaxPaths);
  int best = -1;
  for (int i = 0; i < count; i++)
    for (int j = i + 1; j < count; j++) {
      int total = list[i].hops + list[j].hops;
      if ((best >= 0 && total >= best) || !path_clear(&list[i], avoid) || !path_clear(&list[j], avoid)) continue;
      int shared = list[i].hops == 1 && list[j].hops == 1;
      for (int x = 1; x < list[i].hops && !shared; x++)
        for (int y = 1; y < list[j].hops; y++)
          if (list[i].routers[x] == list[j].routers[y]) shared = 1;
      if (shared) continue;
      best = total;
      use_path(a, &list[i]);
      use_path(b, &list[j]);
    }
  free(list);
  return best >= 0;
}

// the pairs go first and alone, so that no message that a fault diverts can meet a copy
static int replica_mode(plan_t *plan, int mode, int *eval) {
  const int last_delivery = ReplicaCycle - GenOmitWindow - 1;
  avoid_t avoid;
  memset(&avoid, 0, sizeof avoid);
  if (mode == 1) avoid.res[ReplicaFencedLink] = 1;
  plan_mode(plan, mode);
  int first_count = plan->count;

  // seven routers and ten flits on both copies, one idle tick apart; a single copy in the detour mode
  gen_msg_t a = make_msg(GenData, 0, 15, ReplicaLongBuffer, 8);
  gen_msg_t b = a;
  set_dirs(&a, "EEESSS");
  set_dirs(&b, "SSSEEE");
  if (mode == 0 && place_pair(plan, &a, &b, 0, ReplicaBranch - 1, last_delivery, 1)) return 1;
  if (mode == 1 && (!route_clear(&a, &avoid) || place(plan, &a, 0, ReplicaBranch - 1, last_delivery) < 0))
    return fail("data", &a);

  for (int s = 0; s < GenTiles; s++) {
    int dst = (s + ReplicaShift) % GenTiles;
    a = make_msg(GenData, s, dst, ReplicaBuffer, lcg_words());
    b = a;
    if (mode == 1 && s == 0) {
      if (!route_clear(&a, &avoid) || place(plan, &a, 0, ReplicaBranch - 1, last_delivery) < 0)
        return fail("data", &a);
      continue;
    }
    if (!pick_copies(s, dst, &avoid, &a, &b)) return fail("copies", &a);
    for (int n = 0; n < (s == ReplicaTwice ? 2 : 1); n++)
      if (place_pair(plan, &a, &b, n + 1, ReplicaBranch - 1, last_delivery, 0)) return 1;
  }
  int quiet = 0;
  for (int k = first_count; k < plan->count; k++)
    if (plan->messages[k].instant + gen_latency(&plan->messages[k]) > quiet)
      quiet = plan->messages[k].instant + gen_latency(&plan->messages[k]);

  if (mode == 0) {
    int last = modes_reports(plan, &avoid, quiet, ReplicaBranch - 1);
    if (last < 0) return 1;
    *eval = last + ModesEvalSlack;
    if (modes_decisions(plan, &avoid, *eval, ReplicaBranch - 1)) return 1;
  }
  for (int t = 1; t < GenTiles; t++) {
    gen_msg_t sync = make_msg(GenSync, 0, t, 16, 2);
    if (!route_clear(&sync, &avoid) || place(plan, &sync, quiet, ReplicaBranch - 1, last_delivery) < 0)
      return fail("sync", &sync);
  }
  for (int r = 0; r < 2; r++)
    for (int s = 0; s < GenTiles; s++) {
      gen_msg_t msg = make_msg(GenData, s, (s + round_shift[r]) % GenTiles, r, lcg_words());
      if (!route_clear(&msg, &avoid) || place(plan, &msg, quiet, ReplicaBranch - 1, last_delivery) < 0)
        return fail("data", &msg);
    }
  return 0;
}

static int replica_place(plan_t *plan, int *eval) {
  plan->count = 0;
  lcg_state = 13;
  int status = 0;
  for (int mode = 0; mode < ReplicaModes && !status; mode++) status = replica_mode(plan, mode, eval);
  return status;
}

static void replica_print(FILE *out, plan_t *plan, int eval) {
  fprintf(out, "# generated by \"ppn_model gen-replica\" from dv/model/ppn_gen.c, do not edit\n");
  fprintf(out, "# replicated messages: every tile s sends a pair from TX buffer %d to tile (s + %d) mod 16, tile %d\n",
          ReplicaBuffer, ReplicaShift, ReplicaTwice);
  fprintf(out, "# two pairs in one cycle,\n");
  fprintf(out, "# and tile 0 a pair from buffer %d to tile 15 over EEESSS and SSSEEE, seven routers and ten flits\n",
          ReplicaLongBuffer);
  fprintf(out, "# each, one idle tick apart; the pairs are delivered before any other message is sent; then\n");
  fprintf(out, "# syncs and two rounds of ordinary data, and reports and decisions in mode 0\n");
  fprintf(out, "# context bit 4 (fault on link 0>1, id %d) selects mode 1, which keeps off that link and sends\n",
          ReplicaFencedLink);
  fprintf(out, "# tile 0's two messages unpaired, with buffer %d of tile %d and buffer %d of tile 15 unmarked; it has\n",
          ReplicaBuffer, ReplicaShift, ReplicaLongBuffer);
  fprintf(out, "# no reports or decisions, because source rule 6 allows no report pair from tile 0 without that link,\n");
  fprintf(out, "# and it stays in mode 1\n");
  fprintf(out, "cycle %d\n", ReplicaCycle);
  fprintf(out, "eval %d\n", eval);
  qsort(plan->messages, (size_t)plan->count, sizeof(gen_msg_t), compare_placed);
  for (int mode = 0; mode < ReplicaModes; mode++) {
    print_mode(out, plan, mode);
    for (int s = 0; s < GenTiles; s++) {
      if (mode == 1 && s == 0) continue;
      fprintf(out, "mark %d tx %d\n", s, ReplicaBuffer);
      fprintf(out, "mark %d rx %d\n", (s + ReplicaShift) % GenTiles, ReplicaBuffer);
    }
    if (mode == 0) fprintf(out, "mark 0 tx %d\nmark 15 rx %d\n", ReplicaLongBuffer, ReplicaLongBuffer);
    if (mode == 0) fprintf(out, "branch %d 0x10 0x10 1\n", ReplicaBranch);
    fprintf(out, "branch %d 0x00 0x00 %d\n", ReplicaBranch, mode);
  }
}

// the placement keeps rules 1 to 12 by construction; rule 13 is found by loading, and a refused pair moves on
static int gen_replica(FILE *out) {
  plan_t plan;
  plan_open(&plan, ReplicaCycle);
  replica_pair_count = 0;
  int status = 1;
  for (int attempt = 0; attempt < ReplicaAttempts; attempt++) {
    int eval = 0;
    if (replica_place(&plan, &eval)) break;
    FILE *text = tmpfile();
    if (!text) break;
    replica_print(text, &plan, eval);
    rewind(text);
    int rule = model_load_stream(text);
    fclose(text);
    if (rule == 0) {
      replica_print(out, &plan, eval);
      status = 0;
      break;
    }
    const char *error = ppn_model_error();
    const char *where = strstr(error, "mode ");
    const char *tile = strstr(error, "copies of tile ");
    const char *fired = strstr(error, "fired on ");
    int mode, src, instant;
    if (rule != 13 || !where || !tile || !fired || sscanf(where, "mode %d", &mode) != 1 ||
        sscanf(tile, "copies of tile %d", &src) != 1 || sscanf(fired, "fired on %d", &instant) != 1) {
      fprintf(stderr, "ppn_model: gen-replica: %s\n", error);
      break;
    }
    int moved = 0;
    for (int k = 0; k < replica_pair_count && !moved; k++) {
      replica_pair_t *pair = &replica_pairs[k];
      if (pair->mode != mode || pair->src != src || pair->placed != instant) continue;
      pair->first = instant + 1;
      moved = 1;
    }
    if (!moved) {
      fprintf(stderr, "ppn_model: gen-replica: %s\n", error);
      break;
    }
  }
  plan_close(&plan);
  return status;
}

// one tile with more windows than a bank holds
static int gen_windows(FILE *out) {
  const int messages = 1025;
  const int spacing = 4;
  int cycle = messages * spacing + 64;
  fprintf(out, "# generated by \"ppn_model gen-windows\" from dv/model/ppn_gen.c, do not edit\n");
  fprintf(out, "# tile 1 sends %d one-word messages %d ticks apart, so no two windows merge\n",
          messages, spacing);
  fprintf(out, "cycle %d\n\nmode 0\n", cycle);
  for (int k = 0; k < messages; k++) fprintf(out, "tx 1 %d 2 0 1\n", GenFirstInstant + k * spacing);
  return 0;
}

// one tile that receives more list entries than a bank holds
static int gen_entries(FILE *out, const char *count_text) {
  int messages = count_text ? atoi(count_text) : 0;
  if (messages < 1 || messages > 4000) {
    fprintf(stderr, "ppn_model: gen-entries needs a message count\n");
    return 1;
  }
  const int senders[3] = {1, 3, 6};
  const int spacing = 3;
  int cycle = messages * spacing + 64;
  fprintf(out, "# generated by \"ppn_model gen-entries %d\" from dv/model/ppn_gen.c, do not edit\n",
          messages);
  fprintf(out, "# tile 2 receives %d one-word messages and keeps one branch entry, %d list entries\n",
          messages, messages + 1);
  fprintf(out, "cycle %d\n\nmode 0\n", cycle);
  for (int k = 0; k < messages; k++)
    fprintf(out, "tx %d %d 2 0 1\n", senders[k % 3], GenFirstInstant + k * spacing);
  return 0;
}

int ppn_gen_text(int argc, const char *const *argv, FILE *out) {
  if (argc < 1) return 1;
  if (!strcmp(argv[0], "gen-dense") && argc == 1) return gen_dense(out);
  if (!strcmp(argv[0], "gen-detour") && argc == 1) return gen_detour(out);
  if (!strcmp(argv[0], "gen-agree") && argc <= 2) return gen_agree(out, argc == 2 ? argv[1] : NULL);
  if (!strcmp(argv[0], "gen-sweep") && argc == 1) return gen_sweep(out);
  if (!strcmp(argv[0], "gen-modes") && argc == 1) return gen_modes(out);
  if (!strcmp(argv[0], "gen-eight") && argc == 1) return gen_eight(out);
  if (!strcmp(argv[0], "gen-replica") && argc == 1) return gen_replica(out);
  if (!strcmp(argv[0], "gen-windows") && argc == 1) return gen_windows(out);
  if (!strcmp(argv[0], "gen-entries") && argc == 2) return gen_entries(out, argv[1]);
  fprintf(stderr, "ppn_model: unknown generator '%s'\n", argv[0]);
  return 1;
}
