#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ppn_gen.h"
#include "ppn_model.h"

static const char *kind_names[] = {"tx", "sync", "probe", "report", "decision"};

static int usage(void) {
  fprintf(stderr,
          "usage: ppn_model check FILE\n"
          "       ppn_model list FILE\n"
          "       ppn_model sweep FILE [CYCLES]\n"
          "       ppn_model fault FILE KIND SITE [CYCLE [TICK [once]]]\n"
          "       ppn_model transients FILE STEP\n"
          "       ppn_model gen-dense | gen-detour | gen-sweep | gen-modes | gen-eight | gen-replica\n"
          "       ppn_model gen-agree [VARIANT]\n"
          "       ppn_model gen-windows | gen-entries COUNT\n"
          "KIND is none, drop, corrupt, delay or misroute, SITE a resource id\n"
          "VARIANT is late-eval, eval-after-decision, missing-decision, shared-route or\n"
          "shared-decision\n");
  return 2;
}

static int load(const char *path) {
  int status = ppn_model_load(path);
  if (status == 0) return 0;
  printf("%s: refused: %s\n", path, ppn_model_error());
  return 1;
}

static int check(const char *path) {
  if (load(path)) return 1;
  int messages = 0;
  int modes = 0;
  for (int m = 0; m < 8; m++) {
    messages += ppn_model_msg_count(m);
    if (ppn_model_next_mode(m, 0) >= 0) modes++;
  }
  int entries = 0;
  int windows = 0;
  for (int t = 0; t < 16; t++) {
    if (ppn_model_entry_count(t) > entries) entries = ppn_model_entry_count(t);
    if (ppn_model_window_count(t) > windows) windows = ppn_model_window_count(t);
  }
  printf("%s: accepted: cycle %d, %d modes, %d messages, at most %d entries and %d windows per bank\n",
         path, ppn_model_cycle_len(), modes, messages, entries, windows);
  return 0;
}

static int list(const char *path) {
  if (load(path)) return 1;
  printf("cycle %d\n", ppn_model_cycle_len());
  for (int m = 0; m < 8; m++) {
    if (ppn_model_next_mode(m, 0) < 0) continue;
    printf("\nmode %d, %d messages\n", m, ppn_model_msg_count(m));
    printf("%-8s %4s %4s %4s %5s %7s %4s %7s %7s %8s %4s\n", "kind", "src", "dst", "port", "words",
           "instant", "hops", "routers", "latency", "delivery", "copy");
    for (int k = 0; k < ppn_model_msg_count(m); k++) {
      int instant = ppn_model_msg(m, k, 4);
      int delivery = ppn_model_msg(m, k, 5);
      const char *copy = !ppn_model_msg(m, k, 9) ? "-" : ppn_model_msg(m, k, 10) ? "B" : "A";
      printf("%-8s %4d %4d %4d %5d %7d %4d %7d %7d %8d %4s\n", kind_names[ppn_model_msg(m, k, 7)],
             ppn_model_msg(m, k, 0), ppn_model_msg(m, k, 1), ppn_model_msg(m, k, 2),
             ppn_model_msg(m, k, 3), instant, ppn_model_msg(m, k, 6), ppn_model_msg(m, k, 8),
             delivery - instant, delivery, copy);
    }
  }
  return 0;
}

static const char *fault_names[] = {"none", "drop", "corrupt", "delay", "misroute"};
static const char *result_names[] = {"good", "omission", "corruption", "delay", "misroute"};

static const char *resource_name(int res) {
  static char names[4][32];
  static int slot;
  char *name = names[slot++ & 3];
  if (res < 0) {
    snprintf(name, 32, "-");
  } else if (res < 16) {
    snprintf(name, 32, "tile %d", res);
  } else if (res < 32) {
    snprintf(name, 32, "router %d", res - 16);
  } else {
    for (int t = 0; t < 16; t++) {
      const int dx[4] = {0, 1, 0, -1};
      const int dy[4] = {-1, 0, 1, 0};
      for (int d = 0; d < 4; d++) {
        int x = t % 4 + dx[d];
        int y = t / 4 + dy[d];
        if (x < 0 || x > 3 || y < 0 || y > 3) continue;
        int id = d == 1   ? 32 + 2 * (3 * (t / 4) + t % 4)
                 : d == 3 ? 32 + 2 * (3 * (t / 4) + t % 4 - 1) + 1
                 : d == 2 ? 56 + 2 * (4 * (t / 4) + t % 4)
                          : 56 + 2 * (4 * (t / 4 - 1) + t % 4) + 1;
        if (id == res) snprintf(name, 32, "link %d>%d", t, y * 4 + x);
      }
    }
  }
  return name;
}

static int kind_of(const char *text) {
  for (int k = 0; k < 5; k++)
    if (!strcmp(text, fault_names[k])) return k;
  return -1;
}

// first localization after the fault started: 0 none, 1 exact, 2 group holding the site,
// 3 group without it, 4 another resource named
static int verdict(int site, int start, int cycles, int *when) {
  *when = -1;
  for (int c = start; c < cycles; c++) {
    int kind = ppn_model_sim_eval(c, 0);
    if (!kind) continue;
    *when = c;
    if (kind == 1) return ppn_model_sim_eval(c, 2) == site ? 1 : 4;
    for (int k = 0; k < ppn_model_sim_eval(c, 1); k++)
      if (ppn_model_sim_eval(c, 2 + k) == site) return 2;
    return 3;
  }
  return 0;
}

static void describe_eval(int cycle, char *text, size_t size) {
  int kind = ppn_model_sim_eval(cycle, 0);
  if (kind == 1) {
    snprintf(text, size, "named %s (%s)", resource_name(ppn_model_sim_eval(cycle, 2)),
             result_names[ppn_model_sim_eval(cycle, 5) % 5]);
  } else if (kind == 2) {
    int count = ppn_model_sim_eval(cycle, 1);
    snprintf(text, size, "group %s, %s%s%s", resource_name(ppn_model_sim_eval(cycle, 2)),
             resource_name(ppn_model_sim_eval(cycle, 3)), count > 2 ? ", " : "",
             count > 2 ? resource_name(ppn_model_sim_eval(cycle, 4)) : "");
  } else {
    snprintf(text, size, "-");
  }
}

// one permanent fault per kind and resource from tick 0 of cycle 2
static int sweep(const char *path, int cycles) {
  if (load(path)) return 1;
  const int start = 2;
  int totals[5][6];
  int detected[5];
  memset(totals, 0, sizeof totals);
  memset(detected, 0, sizeof detected);
  printf("%-9s %-12s %6s %6s  %s\n", "kind", "site", "detect", "local", "first result");
  for (int kind = 1; kind <= 4; kind++)
    for (int site = 0; site < 80; site++) {
      ppn_model_stim_clear();
      ppn_model_sim_clear();
      ppn_model_sim_fault(kind, site, start, 0, 1);
      if (ppn_model_sim_run(cycles)) {
        printf("simulation failed\n");
        return 1;
      }
      int detect = ppn_model_sim_detect_cycle();
      int when;
      int how = verdict(site, start, cycles, &when);
      char text[160];
      if (when >= 0)
        describe_eval(when, text, sizeof text);
      else
        snprintf(text, sizeof text, "-");
      char detect_text[16];
      char local_text[16];
      snprintf(detect_text, sizeof detect_text, "%d", detect - start);
      snprintf(local_text, sizeof local_text, "%d", when - start);
      printf("%-9s %-12s %6s %6s  %s\n", fault_names[kind], resource_name(site),
             detect >= 0 ? detect_text : "-", when >= 0 ? local_text : "-", text);
      totals[kind][how]++;
      if (detect >= 0 && detect - start <= 1) detected[kind]++;
      if (how == 1 && when - start <= 7) totals[kind][5]++;
    }
  printf("\n%-9s %8s %8s %8s %8s %8s %8s %8s\n", "kind", "faults", "detect2", "exact8", "exact",
         "group", "other", "none");
  int all[8] = {0};
  for (int kind = 1; kind <= 4; kind++) {
    int *row = totals[kind];
    printf("%-9s %8d %8d %8d %8d %8d %8d %8d\n", fault_names[kind], 80, detected[kind], row[5], row[1],
           row[2], row[3] + row[4], row[0]);
    all[0] += 80;
    all[1] += detected[kind];
    all[2] += row[5];
    all[3] += row[1];
    all[4] += row[2];
    all[5] += row[3] + row[4];
    all[6] += row[0];
  }
  printf("%-9s %8d %8d %8d %8d %8d %8d %8d\n", "all", all[0], all[1], all[2], all[3], all[4], all[5],
         all[6]);
  return 0;
}

// one-flit faults of every kind and site on every STEP-th tick of cycle 2: none may name, group, stop,
// cut off or silence anything
static int transients(const char *path, int step) {
  if (load(path)) return 1;
  if (step < 1) return usage();
  const int start = 2, cycles = 8;
  int runs = 0, detected = 0, bad = 0;
  for (int kind = 1; kind <= 4; kind++)
    for (int site = 0; site < 80; site++)
      for (int tick = 1; tick < ppn_model_cycle_len(); tick += step) {
        ppn_model_stim_clear();
        ppn_model_sim_clear();
        ppn_model_sim_fault(kind, site, start, tick, 0);
        if (ppn_model_sim_run(cycles)) {
          printf("simulation failed\n");
          return 1;
        }
        runs++;
        if (ppn_model_sim_detect_cycle() >= 0) detected++;
        int effect = 0;
        for (int c = 0; c < cycles; c++) {
          if (ppn_model_sim_eval(c, 0)) effect = 1;
          for (int t = 0; t < 16; t++)
            for (int field = 1; field <= 3; field++)
              if (ppn_model_sim_tile(c, t, field)) effect = 1;
        }
        if (effect) {
          bad++;
          printf("%s at %s on tick %d: named, grouped, stopped, cut off or silenced\n", fault_names[kind],
                 resource_name(site), tick);
        }
      }
  printf("%d one-flit faults, %d detected, %d with an effect beyond detection\n", runs, detected, bad);
  return bad ? 1 : 0;
}

// cycle-by-cycle trace of one fault
static int fault(int argc, char **argv) {
  if (load(argv[2])) return 1;
  int kind = kind_of(argv[3]);
  int site = atoi(argv[4]);
  int start = argc > 5 ? atoi(argv[5]) : 2;
  int tick = argc > 6 ? atoi(argv[6]) : 0;
  int permanent = !(argc > 7 && !strcmp(argv[7], "once"));
  int cycles = start + 10;
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  if (kind < 0 || ppn_model_sim_fault(kind, site, start, tick, permanent) || ppn_model_sim_run(cycles)) {
    printf("bad fault or simulation failed\n");
    return 1;
  }
  printf("%s at %s from cycle %d tick %d, %s\n", fault_names[kind], resource_name(site), start, tick,
         permanent ? "permanent" : "one tick");
  for (int c = 0; c < cycles; c++) {
    int counts[5] = {0};
    int stopped = 0, cut = 0, silent = 0;
    for (int t = 0; t < 16; t++) {
      for (int r = 0; r < 5; r++) counts[r] += ppn_model_sim_results(c, t, r);
      stopped += ppn_model_sim_tile(c, t, 1);
      cut += ppn_model_sim_tile(c, t, 2);
      silent += ppn_model_sim_tile(c, t, 3);
    }
    char text[160];
    describe_eval(c, text, sizeof text);
    int top = -1;
    for (int r = 0; r < 80; r++)
      if (top < 0 || ppn_model_sim_suspicion(c, r) > ppn_model_sim_suspicion(c, top)) top = r;
    printf("cycle %2d: good %3d omission %3d corruption %3d delay %3d misroute %3d; stopped %d cut %d "
           "silent %d; top %s %d; %s\n",
           c, counts[0], counts[1], counts[2], counts[3], counts[4], stopped, cut, silent,
           resource_name(top), ppn_model_sim_suspicion(c, top), text);
  }
  printf("first detection in cycle %d, first localization in cycle %d\n", ppn_model_sim_detect_cycle(),
         ppn_model_sim_local_cycle());
  return 0;
}

int main(int argc, char **argv) {
  if (argc < 2) return usage();
  if (!strcmp(argv[1], "check") && argc == 3) return check(argv[2]);
  if (!strcmp(argv[1], "list") && argc == 3) return list(argv[2]);
  if (!strcmp(argv[1], "sweep") && (argc == 3 || argc == 4)) return sweep(argv[2], argc == 4 ? atoi(argv[3]) : 12);
  if (!strcmp(argv[1], "fault") && argc >= 5 && argc <= 8) return fault(argc, argv);
  if (!strcmp(argv[1], "transients") && argc == 4) return transients(argv[2], atoi(argv[3]));
  if (!strncmp(argv[1], "gen-", 4)) {
    int status = ppn_gen_text(argc - 1, (const char *const *)(argv + 1), stdout);
    return status ? 2 : 0;
  }
  return usage();
}
