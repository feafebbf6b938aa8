#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ppn_gen.h"
#include "ppn_model.h"

static int passed;
static int failed;
static const char *case_dir = "dv/tests/cases";

static void result(const char *name, int ok, const char *detail) {
  if (ok) {
    passed++;
    printf("PASS %s\n", name);
  } else {
    failed++;
    printf("FAIL %s: %s\n", name, detail);
  }
}

static const char *case_path(const char *file) {
  static char path[512];
  snprintf(path, sizeof path, "%s/%s", case_dir, file);
  return path;
}

// expected outcome of every case file
typedef struct {
  const char *file;
  int code;
  const char *reason;
} case_t;

static const case_t cases[] = {
    {"good_basic.txt", 0, ""},
    {"dense.txt", 0, ""},
    {"detour12.txt", 0, ""},
    {"agree.txt", 0, ""},
    {"entries_limit.txt", 0, ""},
    {"bad_rule1.txt", 1, "tile 1 fires at 12, 2 ticks after a 3-flit message at 10"},
    {"bad_power.txt", 1, "power entry of tile 3 at 10 is within 2 ticks"},
    {"bad_power_close.txt", 1, "power entry of tile 3 at 11 is within 2 ticks"},
    {"bad_rule2.txt", 2, "TX list instant 96 of tile 4 is not before branch instant 96"},
    {"bad_rule2_tick0.txt", 2, "TX list instant 0 of tile 1 is below 1"},
    {"bad_rule2_power0.txt", 2, "TX list instant 0 of tile 3 is below 1"},
    {"bad_rule3.txt", 3, "delivery tick 60 plus 4 is not before the cycle end 64"},
    {"bad_rule4.txt", 4, "35 ticks before the cycle end, needs 36"},
    {"bad_rule5.txt", 5, "not before eval tick"},
    {"bad_rule5_eval.txt", 5, "is not before the first decision slot"},
    {"bad_rule5_missing.txt", 5, "mode 0 has no decision copy from attachment b to tile 3"},
    {"bad_rule6.txt", 6, "report copies from tile 0 share router 1"},
    {"bad_rule6_decision.txt", 6, "decision copies to tile 1 share router 5"},
    {"bad_rule7.txt", 7, "meet at router 1 output 1 on tick 7"},
    {"bad_rule7_modes.txt", 7, "mode 1: flits of lines 9 and 10 meet at router 6 output 4 on tick 7"},
    {"bad_rule8.txt", 8, "tile 2 needs 1017 list entries, more than 1016"},
    {"bad_windows.txt", 8, "tile 1 needs 1025 guard windows, more than 1024"},
    {"bad_rule9.txt", 9, "route 0 to 1 leaves the mesh"},
    {"bad_be_westfirst.txt", 9, "BE route 5 to 0 breaks west-first"},
    {"bad_hops13.txt", 9, "has 13 hops, more than 12"},
    {"bad_uturn.txt", 9, "turns back"},
    {"bad_rule10.txt", 10, "cycle length 50 is outside 64 to 1048576"},
    {"bad_parse.txt", -1, "bad words '9' (line 3)"},
};

static void run_cases(void) {
  for (size_t k = 0; k < sizeof cases / sizeof cases[0]; k++) {
    const case_t *c = &cases[k];
    int code = ppn_model_load(case_path(c->file));
    char name[128];
    char detail[700];
    snprintf(name, sizeof name, "case %s", c->file);
    snprintf(detail, sizeof detail, "returned %d (%s), expected %d (%s)", code, ppn_model_error(),
             c->code, c->reason);
    result(name, code == c->code && strstr(ppn_model_error(), c->reason) != NULL, detail);
  }
}

// committed generated files must match their generator
static void check_generated(const char *file, int argc, const char *const *argv) {
  char name[128];
  snprintf(name, sizeof name, "generated %s", file);
  FILE *fresh = tmpfile();
  FILE *stored = fopen(case_path(file), "rb");
  if (!fresh || !stored || ppn_gen_text(argc, argv, fresh)) {
    result(name, 0, "cannot generate or open");
    if (fresh) fclose(fresh);
    if (stored) fclose(stored);
    return;
  }
  rewind(fresh);
  int a, b;
  long offset = 0;
  do {
    a = fgetc(fresh);
    b = fgetc(stored);
    offset++;
  } while (a == b && a != EOF);
  char detail[128];
  snprintf(detail, sizeof detail, "differs from its generator at byte %ld", offset);
  result(name, a == b, detail);
  fclose(fresh);
  fclose(stored);
}

static void run_generated(void) {
  const char *dense[] = {"gen-dense"};
  const char *detour[] = {"gen-detour"};
  const char *agree[] = {"gen-agree"};
  const char *late[] = {"gen-agree", "late-eval"};
  const char *shared[] = {"gen-agree", "shared-route"};
  const char *decision[] = {"gen-agree", "shared-decision"};
  const char *eval_after[] = {"gen-agree", "eval-after-decision"};
  const char *missing[] = {"gen-agree", "missing-decision"};
  const char *windows[] = {"gen-windows"};
  const char *over[] = {"gen-entries", "1016"};
  const char *limit[] = {"gen-entries", "1015"};
  check_generated("dense.txt", 1, dense);
  check_generated("detour12.txt", 1, detour);
  check_generated("agree.txt", 1, agree);
  check_generated("bad_rule5.txt", 2, late);
  check_generated("bad_rule6.txt", 2, shared);
  check_generated("bad_rule6_decision.txt", 2, decision);
  check_generated("bad_rule5_eval.txt", 2, eval_after);
  check_generated("bad_rule5_missing.txt", 2, missing);
  check_generated("bad_windows.txt", 1, windows);
  check_generated("bad_rule8.txt", 2, over);
  check_generated("entries_limit.txt", 2, limit);
}

// bitwise crc-32, reflected 0xEDB88320, independent of zlib
static uint32_t crc_bits(uint32_t crc, const unsigned char *bytes, size_t count) {
  crc = ~crc;
  for (size_t k = 0; k < count; k++) {
    crc ^= bytes[k];
    for (int bit = 0; bit < 8; bit++) crc = crc & 1 ? crc >> 1 ^ 0xEDB88320u : crc >> 1;
  }
  return ~crc;
}

static uint32_t crc_words(const uint64_t *words, int count) {
  uint32_t crc = 0;
  for (int k = 0; k < count; k++) {
    unsigned char bytes[8];
    for (int b = 0; b < 8; b++) bytes[b] = (unsigned char)(words[k] >> (8 * b));
    crc = crc_bits(crc, bytes, 8);
  }
  return crc;
}

static void run_crc(void) {
  const unsigned char check[] = "123456789";
  result("crc check value 123456789", crc_bits(0, check, 9) == 0xCBF43926u, "bitwise crc is wrong");

  ppn_model_crc_reset();
  ppn_model_crc_word(0);
  char detail[128];
  snprintf(detail, sizeof detail, "got %08x", (unsigned)ppn_model_crc_final());
  uint64_t zero = 0;
  result("crc of one zero word", (uint32_t)ppn_model_crc_final() == crc_words(&zero, 1), detail);

  // a head with its route zeroed and eight payload words
  uint64_t words[9];
  words[0] = (uint64_t)5 << 26 | (uint64_t)0 << 30 | (uint64_t)2 << 34 | (uint64_t)0x34 << 39 |
             (uint64_t)8 << 50 | (uint64_t)2 << 57;
  for (int k = 1; k < 9; k++) words[k] = 0x0123456789ABCDEFull * (uint64_t)k ^ (uint64_t)k << 60;
  ppn_model_crc_reset();
  for (int k = 0; k < 9; k++) ppn_model_crc_word((long long)words[k]);
  snprintf(detail, sizeof detail, "got %08x, expected %08x", (unsigned)ppn_model_crc_final(),
           crc_words(words, 9));
  result("crc of a head and eight words", (uint32_t)ppn_model_crc_final() == crc_words(words, 9),
         detail);

  ppn_model_crc_reset();
  ppn_model_crc_word((long long)0x8000000000000001ull);
  uint64_t edge = 0x8000000000000001ull;
  result("crc byte order", (uint32_t)ppn_model_crc_final() == crc_words(&edge, 1),
         "little-endian byte order broken");
}

static void run_latency(void) {
  char detail[128];
  int worst = ppn_model_latency(7, 10);
  snprintf(detail, sizeof detail, "latency(7, 10) = %d", worst);
  result("latency seven routers ten flits is 29", worst == 29, detail);
  result("latency within the specification's limit of 36", worst <= 36, detail);
  result("latency two routers three flits is 12", ppn_model_latency(2, 3) == 12, "formula");
  result("latency thirteen routers ten flits is 41", ppn_model_latency(13, 10) == 41, "formula");
}

static void run_routes(void) {
  struct {
    int src, dst, route, ok;
    const char *name;
  } routes[] = {
      {5, 0, 0x3B, 1, "5 to 0 west right eject"},
      {5, 7, 0x31, 1, "5 to 7 east straight eject"},
      {5, 0, 0x34, 0, "5 to 0 north then west"},
      {0, 5, 0x36, 1, "0 to 5 south then east"},
      {0, 1, 0x0C, 0, "0 north leaves the mesh"},
      {0, 2, 0x0D, 0, "0 east eject ends at 1"},
      {0, 1, 0x0D, 1, "0 east eject"},
      {0, 1, 0x4D, 0, "code after eject"},
      {0, 0, 0, 1, "own tile zero"},
      {0, 0, 0x0D, 0, "own tile nonzero"},
      {0, 5, 0, 0, "route without eject"},
      {3, 15, 0x3F, 0, "3 west then eject at 2"},
  };
  for (size_t k = 0; k < sizeof routes / sizeof routes[0]; k++) {
    char name[128];
    snprintf(name, sizeof name, "route_ok %s", routes[k].name);
    result(name, ppn_model_route_ok(routes[k].src, routes[k].dst, routes[k].route) == routes[k].ok,
           "wrong verdict");
  }

  // twelve-hop west-first route of the detour case, and a thirteen-hop one
  const char *twelve = "WWWNNESENNES";
  unsigned route = 0;
  int heading = 3;
  route |= 3u;
  for (int k = 1; k < 12; k++) {
    const char *names = "NESW";
    int dir = (int)(strchr(names, twelve[k]) - names);
    int turn = (dir - heading) & 3;
    route |= (unsigned)(turn == 0 ? 0 : turn == 3 ? 1 : 2) << (2 * k);
    heading = dir;
  }
  route |= 3u << 24;
  result("route_ok twelve hops 15 to 7", ppn_model_route_ok(15, 7, (int)route) == 1, "refused");
  result("route_ok twelve hops wrong end", ppn_model_route_ok(15, 11, (int)route) == 0, "accepted");
  result("route_ok no eject in thirteen codes", ppn_model_route_ok(15, 7, (int)(route & 0xFFFFFF)) == 0,
         "accepted");
}

// good_basic.txt against values worked out by hand from the entry layouts
static void expect_word(const char *name, int tile, int addr, int word, uint32_t value) {
  char detail[128];
  uint32_t got = (uint32_t)ppn_model_entry_word(tile, addr, word);
  snprintf(detail, sizeof detail, "tile %d entry %d word %d is %08x, expected %08x", tile, addr, word,
           got, value);
  result(name, got == value, detail);
}

static void run_basic(void) {
  int code = ppn_model_load(case_path("good_basic.txt"));
  result("basic loads", code == 0, ppn_model_error());
  if (code) return;
  result("basic cycle length", ppn_model_cycle_len() == 200, "cycle");
  result("basic entry count tile 5", ppn_model_entry_count(5) == 15, "count");
  result("basic entry count tile 7", ppn_model_entry_count(7) == 13, "count");

  expect_word("basic header tile 5 mode 0", 5, 0, 0, 9u | 8u << 10 | 10u << 20 | 1u << 30);
  expect_word("basic header tile 5 mode 1", 5, 1, 0, 0u | 0u << 10 | 14u << 20 | 1u << 30);
  expect_word("basic header tile 5 mode 2", 5, 2, 0, 0u | 0u << 10 | 13u << 20 | 1u << 30);
  expect_word("basic header mode 3 absent", 5, 3, 0, 0);
  expect_word("basic tx entry word 0", 5, 9, 0, 0u | 10u << 2);
  expect_word("basic tx entry word 1", 5, 9, 1, 0x3Bu | 2u << 30);
  expect_word("basic tx entry word 2", 5, 9, 2, 2u << 3);
  expect_word("basic rx sync word 0", 5, 8, 0, 1u | 16u << 2);
  expect_word("basic rx sync word 1", 5, 8, 1, 0x39u);
  expect_word("basic rx sync word 2", 5, 8, 2, 1u << 2 | 1u << 3);
  expect_word("basic power quiesce word 0", 3, 8, 0, 3u | 30u << 2 | 9u << 22);
  expect_word("basic power wake word 1", 3, 9, 1, 1u);
  expect_word("basic power perf word 1", 2, 14, 1, 2u | 9u << 2);
  expect_word("basic branch word 0", 3, 10, 0, 2u | 150u << 2 | 11u << 22);
  expect_word("basic branch word 1", 3, 10, 1, 3u | 1u << 8 | 1u << 16);
  expect_word("basic branch chain end", 3, 12, 0, 2u | 150u << 2);
  expect_word("basic default branch", 3, 14, 0, 2u | 168u << 2);
  expect_word("basic default branch target", 3, 14, 1, 1u << 16);

  result("basic window tile 5 mode 0", (uint32_t)ppn_model_window(5, 0) == (11u | 5u << 20 | 1u << 31),
         "window");
  result("basic empty window tile 5 mode 1", (uint32_t)ppn_model_window(5, 1) == 1u << 31, "window");
  result("basic window count tile 5", ppn_model_window_count(5) == 3, "count");
  result("basic guard roots tile 5",
         ppn_model_guard_root(5, 0) == 0 && ppn_model_guard_root(5, 1) == 1 &&
             ppn_model_guard_root(5, 2) == 2,
         "roots");

  result("basic next mode 0 context 1", ppn_model_next_mode(0, 1) == 1, "chain");
  result("basic next mode 0 context 3", ppn_model_next_mode(0, 3) == 2, "chain");
  result("basic next mode 0 context 0", ppn_model_next_mode(0, 0) == 0, "chain");
  result("basic next mode 1 default", ppn_model_next_mode(1, 0xFF) == 1, "chain");
  result("basic next mode 2", ppn_model_next_mode(2, 0x55) == 0, "chain");
  result("basic next mode 3 absent", ppn_model_next_mode(3, 0) == -1, "chain");

  result("basic be route 5 to 0 override", ppn_model_be_route(5, 0) == 0x3B, "route");
  result("basic be route 5 to 7 default", ppn_model_be_route(5, 7) == 0x31, "route");
  result("basic be route to itself", ppn_model_be_route(5, 5) == 0, "route");

  uint64_t head = 0x3Bull | 5ull << 26 | 0ull << 30 | 2ull << 34 | 0x34ull << 39 | 3ull << 50 |
                  2ull << 57;
  result("basic head of tile 5 message in cycle 0x1234",
         (uint64_t)ppn_model_head(0, 1, 0x1234) == head, "head");
  uint64_t sync = 0x39ull | 5ull << 30 | 16ull << 34 | 0xFFull << 39 | 2ull << 50 | 1ull << 54 |
                  2ull << 57;
  result("basic head of sync in cycle 255", (uint64_t)ppn_model_head(0, 0, 255) == sync, "head");
  uint64_t moded = 0x0Full | 2ull << 26 | 1ull << 30 | 0x01ull << 39 | 2ull << 47 | 2ull << 50 | 1ull << 57;
  result("basic head carries mode tag", (uint64_t)ppn_model_head(2, 0, 0x101) == moded, "head");

  result("basic sync on instant 1 delivered on 16",
         ppn_model_msg(0, 0, 4) == 1 && ppn_model_msg(0, 0, 5) == 1 + 3 + 2 * 3 + 3 + 3, "fields");
  result("basic msg fields",
         ppn_model_msg_count(0) == 3 && ppn_model_msg(0, 1, 0) == 5 && ppn_model_msg(0, 1, 1) == 0 &&
             ppn_model_msg(0, 1, 2) == 2 && ppn_model_msg(0, 1, 3) == 3 &&
             ppn_model_msg(0, 1, 4) == 10 && ppn_model_msg(0, 1, 5) == 10 + 3 + 6 + 4 + 3 &&
             ppn_model_msg(0, 1, 6) == 2 && ppn_model_msg(0, 1, 7) == 0 &&
             ppn_model_msg(0, 1, 8) == 3 && ppn_model_msg(0, 0, 7) == 1,
         "fields");
}

// decode a loaded image and check it against the message list
typedef struct {
  int kind, instant, next, tile, port, words;
  unsigned route;
} entry_t;

static entry_t read_entry(int tile, int addr) {
  uint32_t w0 = (uint32_t)ppn_model_entry_word(tile, addr, 0);
  uint32_t w1 = (uint32_t)ppn_model_entry_word(tile, addr, 1);
  uint32_t w2 = (uint32_t)ppn_model_entry_word(tile, addr, 2);
  entry_t e;
  e.kind = (int)(w0 & 3);
  e.instant = (int)(w0 >> 2 & 0xFFFFF);
  e.next = (int)(w0 >> 22);
  e.route = w1 & 0x3FFFFFF;
  e.tile = (int)(w1 >> 26 & 15);
  e.port = (int)(w1 >> 30 | (w2 & 7) << 2);
  e.words = (int)(w2 >> 3) + 1;
  return e;
}

static int image_consistent(char *detail, size_t size) {
  int listed[8] = {0};
  for (int t = 0; t < 16; t++) {
    for (int m = 0; m < 8; m++) {
      uint32_t header = (uint32_t)ppn_model_entry_word(t, m, 0);
      if (!(header >> 30 & 1)) continue;
      int roots[2] = {(int)(header & 0x3FF), (int)(header >> 10 & 0x3FF)};
      for (int list = 0; list < 2; list++) {
        int last = -1;
        int steps = 0;
        for (int addr = roots[list]; addr; addr = read_entry(t, addr).next) {
          entry_t e = read_entry(t, addr);
          if (++steps > 1024 || addr >= ppn_model_entry_count(t)) {
            snprintf(detail, size, "tile %d mode %d list %d does not end", t, m, list);
            return 0;
          }
          if (e.instant < last) {
            snprintf(detail, size, "tile %d mode %d list %d out of order at %d", t, m, list, addr);
            return 0;
          }
          last = e.instant;
          if (e.kind == 3 && list == 0) continue;
          if (e.kind != list) {
            snprintf(detail, size, "tile %d entry %d has kind %d in list %d", t, addr, e.kind, list);
            return 0;
          }
          int found = 0;
          for (int k = 0; k < ppn_model_msg_count(m) && !found; k++) {
            int src = ppn_model_msg(m, k, 0);
            int dst = ppn_model_msg(m, k, 1);
            int when = ppn_model_msg(m, k, list ? 5 : 4);
            found = (list ? dst == t && src == e.tile : src == t && dst == e.tile) &&
                    when == e.instant && ppn_model_msg(m, k, 2) == e.port &&
                    ppn_model_msg(m, k, 3) == e.words &&
                    (unsigned)(ppn_model_head(m, k, 0) & 0x3FFFFFF) == e.route;
          }
          if (!found) {
            snprintf(detail, size, "tile %d entry %d matches no message", t, addr);
            return 0;
          }
          listed[m]++;
        }
      }
    }
  }
  for (int m = 0; m < 8; m++)
    if (listed[m] != 2 * ppn_model_msg_count(m)) {
      snprintf(detail, size, "mode %d lists %d entries for %d messages", m, listed[m],
               ppn_model_msg_count(m));
      return 0;
    }
  return 1;
}

// every flit of a tile lies in one window of its mode, and windows are ordered and end with last
static int windows_cover(char *detail, size_t size) {
  for (int t = 0; t < 16; t++)
    for (int m = 0; m < 8; m++) {
      if (ppn_model_next_mode(m, 0) < 0) continue;
      int root = ppn_model_guard_root(t, m);
      int end = root;
      while (end < ppn_model_window_count(t) && !((uint32_t)ppn_model_window(t, end) >> 31)) end++;
      if (end >= ppn_model_window_count(t)) {
        snprintf(detail, size, "tile %d mode %d has no last window", t, m);
        return 0;
      }
      int covered_ticks = 0;
      for (int w = root; w <= end; w++) {
        uint32_t window = (uint32_t)ppn_model_window(t, w);
        covered_ticks += (int)(window >> 20 & 0x7FF);
        if (w > root) {
          uint32_t prev = (uint32_t)ppn_model_window(t, w - 1);
          if ((window & 0xFFFFF) < (prev & 0xFFFFF) + (prev >> 20 & 0x7FF)) {
            snprintf(detail, size, "tile %d mode %d windows overlap at %d", t, m, w);
            return 0;
          }
        }
      }
      int flit_ticks = 0;
      for (int k = 0; k < ppn_model_msg_count(m); k++) {
        if (ppn_model_msg(m, k, 0) != t) continue;
        int first = ppn_model_msg(m, k, 4) + 1;
        int last = first + ppn_model_msg(m, k, 3) + 1;
        flit_ticks += last - first + 1;
        int inside = 0;
        for (int w = root; w <= end && !inside; w++) {
          uint32_t window = (uint32_t)ppn_model_window(t, w);
          int start = (int)(window & 0xFFFFF);
          int length = (int)(window >> 20 & 0x7FF);
          inside = start <= first && last < start + length;
        }
        if (!inside) {
          snprintf(detail, size, "tile %d mode %d message %d is outside every window", t, m, k);
          return 0;
        }
      }
      if (flit_ticks != covered_ticks) {
        snprintf(detail, size, "tile %d mode %d windows open %d ticks for %d flits", t, m,
                 covered_ticks, flit_ticks);
        return 0;
      }
    }
  return 1;
}

static void run_images(void) {
  const char *files[] = {"good_basic.txt", "dense.txt", "detour12.txt", "agree.txt",
                         "entries_limit.txt"};
  for (size_t k = 0; k < sizeof files / sizeof files[0]; k++) {
    char name[128];
    char detail[256] = "load refused";
    int ok = ppn_model_load(case_path(files[k])) == 0;
    snprintf(name, sizeof name, "image lists of %s", files[k]);
    result(name, ok && image_consistent(detail, sizeof detail), detail);
    snprintf(name, sizeof name, "guard windows of %s", files[k]);
    result(name, ok && windows_cover(detail, sizeof detail), detail);
  }
}

// what the generated cases promise
static void run_dense(void) {
  char detail[256];
  if (ppn_model_load(case_path("dense.txt"))) {
    result("dense loads", 0, ppn_model_error());
    return;
  }
  int sent[16] = {0}, received[16] = {0}, synced[16] = {0};
  int longest = 0;
  for (int k = 0; k < ppn_model_msg_count(0); k++) {
    int kind = ppn_model_msg(0, k, 7);
    int words = ppn_model_msg(0, k, 3);
    if (kind == 0 && (words < 1 || words > 8)) longest = -100;
    if (kind == 0) sent[ppn_model_msg(0, k, 0)]++;
    if (kind == 0) received[ppn_model_msg(0, k, 1)]++;
    if (kind == 1 && ppn_model_msg(0, k, 0) == 0) synced[ppn_model_msg(0, k, 1)]++;
    if (ppn_model_msg(0, k, 8) == 7 && words == 8) {
      int latency = ppn_model_msg(0, k, 5) - ppn_model_msg(0, k, 4);
      if (latency == 29) longest++;
    }
  }
  int every = 1;
  for (int t = 0; t < 16; t++) {
    if (sent[t] < 3 || received[t] < 3) every = 0;
    if (t && synced[t] != 1) every = 0;
  }
  result("dense every tile sends and receives data", every, "a tile is short of messages or syncs");
  result("dense has a seven-router ten-flit message of latency 29", longest > 0, "missing");
  snprintf(detail, sizeof detail, "cycle %d", ppn_model_cycle_len());
  result("dense cycle is a few hundred ticks",
         ppn_model_cycle_len() >= 128 && ppn_model_cycle_len() <= 1024, detail);

  if (ppn_model_load(case_path("detour12.txt"))) {
    result("detour12 loads", 0, ppn_model_error());
    return;
  }
  int detour = 0;
  int syncs = 0;
  for (int k = 0; k < ppn_model_msg_count(0); k++) {
    if (ppn_model_msg(0, k, 6) == 12 &&
        ppn_model_msg(0, k, 5) - ppn_model_msg(0, k, 4) ==
            ppn_model_latency(13, ppn_model_msg(0, k, 3) + 2))
      detour++;
    if (ppn_model_msg(0, k, 7) == 1) syncs++;
  }
  result("detour12 has a twelve-hop message and fifteen syncs", detour == 1 && syncs == 15, "missing");
  result("detour12 BE route is twelve hops and legal",
         ppn_model_route_ok(15, 7, ppn_model_be_route(15, 7)) &&
             (ppn_model_be_route(15, 7) >> 24) == 3,
         "route");
}

int main(int argc, char **argv) {
  if (argc > 1) case_dir = argv[1];
  run_cases();
  run_generated();
  run_crc();
  run_latency();
  run_routes();
  run_basic();
  run_images();
  run_dense();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
