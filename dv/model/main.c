#include <stdio.h>
#include <string.h>

#include "ppn_gen.h"
#include "ppn_model.h"

static const char *kind_names[] = {"tx", "sync", "probe", "report", "decision"};

static int usage(void) {
  fprintf(stderr,
          "usage: ppn_model check FILE\n"
          "       ppn_model list FILE\n"
          "       ppn_model gen-dense | gen-detour | gen-agree [VARIANT]\n"
          "       ppn_model gen-windows | gen-entries COUNT\n"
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
    printf("%-8s %4s %4s %4s %5s %7s %4s %7s %7s %8s\n", "kind", "src", "dst", "port", "words",
           "instant", "hops", "routers", "latency", "delivery");
    for (int k = 0; k < ppn_model_msg_count(m); k++) {
      int instant = ppn_model_msg(m, k, 4);
      int delivery = ppn_model_msg(m, k, 5);
      printf("%-8s %4d %4d %4d %5d %7d %4d %7d %7d %8d\n", kind_names[ppn_model_msg(m, k, 7)],
             ppn_model_msg(m, k, 0), ppn_model_msg(m, k, 1), ppn_model_msg(m, k, 2),
             ppn_model_msg(m, k, 3), instant, ppn_model_msg(m, k, 6), ppn_model_msg(m, k, 8),
             delivery - instant, delivery);
    }
  }
  return 0;
}

int main(int argc, char **argv) {
  if (argc < 2) return usage();
  if (!strcmp(argv[1], "check") && argc == 3) return check(argv[2]);
  if (!strcmp(argv[1], "list") && argc == 3) return list(argv[2]);
  if (!strncmp(argv[1], "gen-", 4)) {
    int status = ppn_gen_text(argc - 1, (const char *const *)(argv + 1), stdout);
    return status ? 2 : 0;
  }
  return usage();
}
