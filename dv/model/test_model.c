#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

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
    {"sweep.txt", 0, ""},
    {"modes.txt", 0, ""},
    {"eight.txt", 0, ""},
    {"replica.txt", 0, ""},
    {"replica_gap.txt", 0, ""},
    {"replica_corner.txt", 0, ""},
    {"replica_latency.txt", 0, ""},
    {"fault_small.txt", 0, ""},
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
    {"bad_rule11.txt", 11, "mode 0: copy A of tile 0 buffer 2 has no copy B as the next TX entry (line 5)"},
    {"bad_rule11_words.txt", 11, "copies of tile 0 buffer 2 carry 1 and 2 words (line 6)"},
    {"bad_rule11_dst.txt", 11, "copies of tile 0 buffer 2 go to tiles 5 and 4 (line 6)"},
    {"bad_rule11_unmarked.txt", 11, "mode 1: RX buffer 2 of tile 5 is not marked for the pair from tile 0"},
    {"bad_rule11_unpaired.txt", 11, "marked RX buffer 2 of tile 5 receives an unpaired message from tile 6"},
    {"bad_rule12.txt", 12, "copies of tile 0 buffer 1 to tile 10 share router 6 (line 6)"},
    {"bad_rule12_link.txt", 12, "copies of tile 0 buffer 1 to tile 1 share link 0>1 (line 6)"},
    {"bad_rule12_corner.txt", 12, "mode 1: copies of tile 0 buffer 4 to tile 5 share router 4"},
    {"bad_rule13.txt", 13, "a delay at router 1 (id 17) loses both copies of tile 0 buffer 0 to tile 5 fired on 2"},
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
  const char *sweep[] = {"gen-sweep"};
  const char *modes[] = {"gen-modes"};
  const char *eight[] = {"gen-eight"};
  const char *replica[] = {"gen-replica"};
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
  check_generated("sweep.txt", 1, sweep);
  check_generated("modes.txt", 1, modes);
  check_generated("eight.txt", 1, eight);
  check_generated("replica.txt", 1, replica);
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
          if (e.kind == 3 && list == 0) {
            if (e.instant < last) {
              snprintf(detail, size, "tile %d mode %d list %d out of order at %d", t, m, list, addr);
              return 0;
            }
            last = e.instant;
            continue;
          }
          if (e.kind != list) {
            snprintf(detail, size, "tile %d entry %d has kind %d in list %d", t, addr, e.kind, list);
            return 0;
          }
          int found = -1;
          for (int k = 0; k < ppn_model_msg_count(m) && found < 0; k++) {
            int src = ppn_model_msg(m, k, 0);
            int dst = ppn_model_msg(m, k, 1);
            int when = ppn_model_msg(m, k, list ? 5 : 4);
            if ((list ? dst == t && src == e.tile : src == t && dst == e.tile) && when == e.instant &&
                ppn_model_msg(m, k, 2) == e.port && ppn_model_msg(m, k, 3) == e.words &&
                (unsigned)(ppn_model_head(m, k, 0) & 0x3FFFFFF) == e.route)
              found = k;
          }
          if (found < 0) {
            snprintf(detail, size, "tile %d entry %d matches no message", t, addr);
            return 0;
          }

          // an RX pair sits at its earlier tick, copy A first and copy B next
          int key = e.instant;
          int partner = ppn_model_msg(m, found, 11);
          if (list && partner >= 0) {
            int other = ppn_model_msg(m, partner, 5);
            if (other < key) key = other;
            if (ppn_model_msg(m, found, 10) == 0) {
              entry_t next = read_entry(t, e.next);
              if (!e.next || next.tile != e.tile || next.port != e.port ||
                  next.instant != ppn_model_msg(m, partner, 5) ||
                  next.route != (unsigned)(ppn_model_head(m, partner, 0) & 0x3FFFFFF)) {
                snprintf(detail, size, "tile %d mode %d: copy B does not follow copy A at %d", t, m, addr);
                return 0;
              }
            }
          }
          if (list && partner >= 0 && ppn_model_msg(m, found, 10) == 1 ? key != last : key < last) {
            snprintf(detail, size, "tile %d mode %d list %d out of order at %d", t, m, list, addr);
            return 0;
          }
          last = key;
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
  const char *files[] = {"good_basic.txt",  "dense.txt",        "detour12.txt",        "agree.txt",
                         "sweep.txt",       "fault_small.txt",  "entries_limit.txt",   "modes.txt",
                         "replica.txt",     "replica_gap.txt",  "replica_corner.txt",  "replica_latency.txt"};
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

// resource sets and paths, written here apart from the model's own walker
typedef struct {
  uint64_t w[2];
} rset_t;

static void rs_add(rset_t *set, int res) { set->w[res / 64] |= 1ull << (res % 64); }
static int rs_has(const rset_t *set, int res) { return (int)(set->w[res / 64] >> (res % 64) & 1); }

// link ids from the resource table of the specification
static int link_between(int from, int to) {
  int fx = from % 4, fy = from / 4, tx = to % 4, ty = to / 4;
  if (ty == fy && tx == fx + 1) return 32 + 2 * (3 * fy + fx);
  if (ty == fy && tx == fx - 1) return 32 + 2 * (3 * fy + tx) + 1;
  if (tx == fx && ty == fy + 1) return 56 + 2 * (4 * fy + fx);
  return 56 + 2 * (4 * ty + fx) + 1;
}

static int route_path(int src, unsigned route, rset_t *set) {
  const int dx[4] = {0, 1, 0, -1};
  const int dy[4] = {-1, 0, 1, 0};
  memset(set, 0, sizeof *set);
  rs_add(set, src);
  rs_add(set, 16 + src);
  int x = src % 4, y = src / 4;
  int heading = (int)(route & 3);
  for (int k = 1; k <= 12; k++) {
    int nx = x + dx[heading], ny = y + dy[heading];
    if (nx < 0 || nx > 3 || ny < 0 || ny > 3) return -1;
    rs_add(set, link_between(4 * y + x, 4 * ny + nx));
    x = nx;
    y = ny;
    rs_add(set, 16 + 4 * y + x);
    int code = (int)(route >> (2 * k) & 3);
    if (code == 3) return 4 * y + x;
    if (code == 1) heading = (heading + 3) % 4;
    if (code == 2) heading = (heading + 1) % 4;
  }
  return -1;
}

static unsigned xy_route(int src, int dst) {
  int dirs[8], n = 0;
  for (int x = src % 4; x < dst % 4; x++) dirs[n++] = 1;
  for (int x = src % 4; x > dst % 4; x--) dirs[n++] = 3;
  for (int y = src / 4; y < dst / 4; y++) dirs[n++] = 2;
  for (int y = src / 4; y > dst / 4; y--) dirs[n++] = 0;
  unsigned route = (unsigned)dirs[0];
  for (int k = 1; k < n; k++) {
    int turn = (dirs[k] - dirs[k - 1] + 4) % 4;
    route |= (unsigned)(turn == 0 ? 0 : turn == 3 ? 1 : 2) << (2 * k);
  }
  return route | 3u << (2 * n);
}

static unsigned msg_route(int mode, int k) { return (unsigned)(ppn_model_head(mode, k, 0) & 0x3FFFFFF); }

// report payload packing as the interface gives it
static void pack_bits(uint64_t *words, int lsb, int width, uint64_t value) {
  for (int k = 0; k < width; k++)
    if (value >> k & 1) words[(lsb + k) / 64] |= 1ull << ((lsb + k) % 64);
}

static uint32_t record_of(unsigned route, int src, int result) {
  return (route & 0xFFFFFF) << 6 | (uint32_t)src << 2 | (uint32_t)(result - 1);
}

static void run_sweep_image(void) {
  char detail[256];
  if (ppn_model_load(case_path("sweep.txt"))) {
    result("sweep loads", 0, ppn_model_error());
    return;
  }
  int cycle = ppn_model_cycle_len();
  int eval = ppn_model_eval_tick();
  int branch = ppn_model_branch_instant(0);
  snprintf(detail, sizeof detail, "cycle %d, eval %d, branch %d", cycle, eval, branch);
  result("sweep cycle 268, eval 162, branch 236", cycle == 268 && eval == 162 && branch == 236, detail);

  int probe_pairs[16][16] = {{0}};
  int kinds[5] = {0};
  int probes_xy = 1, slack = 1, quiet = 1;
  for (int k = 0; k < ppn_model_msg_count(0); k++) {
    int kind = ppn_model_msg(0, k, 7);
    int src = ppn_model_msg(0, k, 0);
    int dst = ppn_model_msg(0, k, 1);
    int delivery = ppn_model_msg(0, k, 5);
    kinds[kind]++;
    if (kind == 2) {
      probe_pairs[src][dst]++;
      if (msg_route(0, k) != xy_route(src, dst) || ppn_model_msg(0, k, 3) != 1 || ppn_model_msg(0, k, 2) != 17)
        probes_xy = 0;
    }
    if (kind == 3 && delivery + 1 >= eval) slack = 0;
    if (kind == 4 && delivery + 1 >= branch) slack = 0;
    if (delivery > eval + 90) quiet = 0;
  }
  int all_pairs = 1;
  for (int s = 0; s < 16; s++)
    for (int d = 0; d < 16; d++)
      if (probe_pairs[s][d] != (s != d)) all_pairs = 0;
  snprintf(detail, sizeof detail, "tx %d sync %d probe %d report %d decision %d", kinds[0], kinds[1],
           kinds[2], kinds[3], kinds[4]);
  result("sweep has 15 syncs, 240 probes, 30 reports, 30 decisions",
         kinds[0] == 0 && kinds[1] == 15 && kinds[2] == 240 && kinds[3] == 30 && kinds[4] == 30, detail);
  result("sweep probes one per ordered pair, XY route, port 17, one word", all_pairs && probes_xy, "pattern");
  result("sweep copies one tick late still count", slack, "report or decision copy without slack");

  // the two decision copies to a tile leave an idle tick between them on its eject output
  int apart = 1;
  for (int i = 0; i < ppn_model_msg_count(0); i++)
    for (int j = i + 1; j < ppn_model_msg_count(0); j++) {
      if (ppn_model_msg(0, i, 7) != 4 || ppn_model_msg(0, j, 7) != 4) continue;
      if (ppn_model_msg(0, i, 1) != ppn_model_msg(0, j, 1)) continue;
      int head_i = ppn_model_msg(0, i, 4) + 3 + 2 * ppn_model_msg(0, i, 6) + 1;
      int head_j = ppn_model_msg(0, j, 4) + 3 + 2 * ppn_model_msg(0, j, 6) + 1;
      int tail_i = head_i + ppn_model_msg(0, i, 3) + 1;
      int tail_j = head_j + ppn_model_msg(0, j, 3) + 1;
      if (tail_i + 1 >= head_j && tail_j + 1 >= head_i) apart = 0;
    }
  result("sweep decision copies to a tile an idle tick apart at its eject", apart, "adjacent copies");
  result("sweep traffic ends before the fence tick", quiet && eval + 97 < cycle, "late delivery");

  // probe path sets: every resource covered and no two alike
  int probe_index = 0;
  uint64_t sets[80][4];
  memset(sets, 0, sizeof sets);
  for (int k = 0; k < ppn_model_msg_count(0); k++) {
    if (ppn_model_msg(0, k, 7) != 2) continue;
    rset_t path;
    route_path(ppn_model_msg(0, k, 0), msg_route(0, k), &path);
    for (int r = 0; r < 80; r++)
      if (rs_has(&path, r)) sets[r][probe_index / 64] |= 1ull << (probe_index % 64);
    probe_index++;
  }
  int uncovered = 0, alike = 0;
  for (int r = 0; r < 80; r++) {
    if (!(sets[r][0] | sets[r][1] | sets[r][2] | sets[r][3])) uncovered++;
    for (int q = r + 1; q < 80; q++)
      if (!memcmp(sets[r], sets[q], sizeof sets[r])) alike++;
  }
  snprintf(detail, sizeof detail, "%d uncovered, %d pairs alike", uncovered, alike);
  result("sweep probes cover all 80 resources and separate every pair", !uncovered && !alike, detail);
}

// the fault-free sweep: every message good, every report taken, good vectors as sent
static void run_sweep_clean(void) {
  char detail[256];
  if (ppn_model_load(case_path("sweep.txt"))) return;
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  int cycles = 4;
  int ok = ppn_model_sim_run(cycles) == 0;
  int messages = ppn_model_msg_count(0);
  int received[16] = {0};
  rset_t good[16];
  memset(good, 0, sizeof good);
  for (int k = 0; k < messages; k++) {
    int dst = ppn_model_msg(0, k, 1);
    rset_t path;
    route_path(ppn_model_msg(0, k, 0), msg_route(0, k), &path);
    good[dst].w[0] |= path.w[0];
    good[dst].w[1] |= path.w[1];
    received[dst]++;
  }
  int all_good = ok, reports = ok, copies = ok, vectors = ok;
  for (int c = 0; c < cycles && ok; c++)
    for (int t = 0; t < 16; t++) {
      if (ppn_model_sim_results(c, t, 0) != received[t] || ppn_model_sim_record_count(c, t) != 0) all_good = 0;
      int how = ppn_model_sim_report_taken(c, t);
      if (how != (t == 5 || t == 10 ? 3 : 1) && !(how == 2 && t != 5 && t != 10)) reports = 0;
      for (int side = 0; side < 2; side++)
        if (ppn_model_sim_decision_copy(c, t, side) != 1 ||
            ppn_model_sim_report_copy(c, t, side) != ((t == 5 && side == 0) || (t == 10 && side == 1) ? -1 : 1))
          copies = 0;
      uint64_t w1 = (uint64_t)ppn_model_sim_report(c, t, 1);
      uint64_t w2 = (uint64_t)ppn_model_sim_report(c, t, 2);
      uint64_t want1 = c ? good[t].w[0] : 0;
      uint64_t want2 = c ? good[t].w[1] & 0xFFFF : 0;
      if (w1 != want1 || w2 != want2 || (uint64_t)ppn_model_sim_report(c, t, 0) != 0) vectors = 0;
    }
  result("sweep without fault: every message good", all_good, "a failure result");
  result("sweep without fault: every tile's report taken, attachments internally", reports, "report intake");
  result("sweep without fault: every copy arrives", copies, "copy lost");
  result("sweep without fault: reports carry the previous cycle's good paths", vectors, "good vector");
  snprintf(detail, sizeof detail, "detect %d local %d", ppn_model_sim_detect_cycle(), ppn_model_sim_local_cycle());
  result("sweep without fault: nothing detected or named",
         ppn_model_sim_detect_cycle() < 0 && ppn_model_sim_local_cycle() < 0, detail);
}

// fault_small.txt: message A 4 to 6 east east on instant 2, B 1 to 6 south east on instant 5;
// A leaves router 5 east on ticks 8 to 10 and B on 11 to 13
enum { RouteA = 0x31, RouteB = 0x36, Link45 = 38, Link56 = 40 };

typedef struct {
  const char *name;
  int kind;
  int site;
  int tick;
  int permanent;
  int tile;
  int cycle;
  int good;
  int records;
  uint32_t record[2];
} small_case_t;

static void run_fault_small(void) {
  const uint32_t omit_a = record_of(RouteA, 4, 1), corrupt_a = record_of(RouteA, 4, 2);
  const uint32_t delay_a = record_of(RouteA, 4, 3), omit_b = record_of(RouteB, 1, 1);
  const uint32_t corrupt_b = record_of(RouteB, 1, 2), delay_b = record_of(RouteB, 1, 3);
  const small_case_t cases_small[] = {
      {"drop on link 4>5: A omitted at 6", 1, Link45, 0, 1, 6, 1, 1, 1, {omit_a, 0}},
      {"misroute on link 4>5: A omitted at 6", 4, Link45, 0, 1, 6, 1, 1, 1, {omit_a, 0}},
      {"misroute on link 4>5: A turns north and ejects at 1", 4, Link45, 0, 1, 1, 1, 0, 1, {record_of(0, 4, 4), 0}},
      {"corrupt on link 5>6: both corrupted in order", 2, Link56, 0, 1, 6, 1, 0, 2, {corrupt_a, corrupt_b}},
      {"delay on link 5>6: both delayed in order", 3, Link56, 0, 1, 6, 3, 0, 2, {delay_a, delay_b}},
      {"delay on tile 4: tail out of window, A corrupted", 3, 4, 0, 1, 6, 1, 1, 1, {corrupt_a, 0}},
      {"delay on tile 4: second cycle still passes to the violation", 3, 4, 0, 1, 6, 2, 1, 1, {corrupt_a, 0}},
      {"delay on tile 4: cut off in the third cycle, A omitted", 3, 4, 0, 1, 6, 3, 1, 1, {omit_a, 0}},
      {"delay on link 4>5: A's tail loses to B's head at router 5", 3, Link45, 0, 1, 6, 2, 1, 1, {corrupt_a, 0}},
      {"misroute on tile 4: A heads north off the mesh", 4, 4, 0, 1, 6, 1, 1, 1, {omit_a, 0}},
      {"misroute on router 5: both omitted at 6", 4, 21, 0, 1, 6, 1, 0, 2, {omit_a, omit_b}},
      {"misroute on router 5: A ejects at 1", 4, 21, 0, 1, 1, 1, 0, 1, {record_of(0, 4, 4), 0}},
      {"misroute on router 5: B goes straight south and ejects at 9", 4, 21, 0, 1, 9, 1, 0, 1, {record_of(0, 1, 4), 0}},
      {"one-tick drop of A's body: truncated, corrupted", 1, Link45, 7, 0, 6, 1, 1, 1, {corrupt_a, 0}},
      {"one-tick drop of A's body: next cycle clean", 1, Link45, 7, 0, 6, 2, 2, 0, {0, 0}},
      {"drop before the fault starts: cycle 0 clean", 1, Link45, 0, 1, 6, 0, 2, 0, {0, 0}},
  };
  if (ppn_model_load(case_path("fault_small.txt"))) {
    result("fault_small loads", 0, ppn_model_error());
    return;
  }
  for (size_t k = 0; k < sizeof cases_small / sizeof cases_small[0]; k++) {
    const small_case_t *c = &cases_small[k];
    ppn_model_stim_clear();
    ppn_model_sim_clear();
    ppn_model_sim_fault(c->kind, c->site, 1, c->tick, c->permanent);
    int ok = ppn_model_sim_run(4) == 0;
    char name[160], detail[256];
    snprintf(name, sizeof name, "fault_small %s", c->name);
    ok = ok && ppn_model_sim_results(c->cycle, c->tile, 0) == c->good &&
         ppn_model_sim_record_count(c->cycle, c->tile) == c->records;
    for (int i = 0; i < c->records; i++)
      if ((uint32_t)ppn_model_sim_record(c->cycle, c->tile, i) != c->record[i]) ok = 0;
    snprintf(detail, sizeof detail, "good %d, %d records, first %08x %08x", ppn_model_sim_results(c->cycle, c->tile, 0),
             ppn_model_sim_record_count(c->cycle, c->tile), ppn_model_sim_record(c->cycle, c->tile, 0),
             ppn_model_sim_record(c->cycle, c->tile, 1));
    result(name, ok, detail);
  }

  // side effects worked out with the cases above
  ppn_model_sim_clear();
  ppn_model_sim_fault(3, 4, 1, 0, 1);
  ppn_model_sim_run(4);
  result("fault_small tile 4 delay: cut off from the second faulty cycle",
         !ppn_model_sim_tile(1, 4, 2) && ppn_model_sim_tile(2, 4, 2) && ppn_model_sim_tile(3, 4, 2), "cut-off");
  result("fault_small tile 4 delay: the poisoned tail collides in cycles 1 and 2", ppn_model_sim_counter(0) == 2,
         "collisions");
  ppn_model_sim_fault(3, Link45, 1, 0, 1);
  ppn_model_sim_run(4);
  result("fault_small link 4>5 delay: one collision per cycle", ppn_model_sim_counter(0) == 3, "collisions");
  ppn_model_sim_fault(4, 4, 1, 0, 1);
  ppn_model_sim_run(4);
  result("fault_small tile 4 misroute: one route error per cycle", ppn_model_sim_counter(1) == 3, "route errors");
  int ticks = 0;
  for (int t = 0; t < 16; t++) ticks += ppn_model_sim_route_errors(t);
  result("fault_small tile 4 misroute: three router ticks with a route error", ticks == 3, "route error ticks");
  ppn_model_sim_fault(4, 4, 1, 0, 1);
  ppn_model_sim_fault_end(2, 0);
  ppn_model_sim_run(4);
  ticks = 0;
  for (int t = 0; t < 16; t++) ticks += ppn_model_sim_route_errors(t);
  result("fault_small tile 4 misroute ended at cycle 2: one router tick with a route error", ticks == 1,
         "route error ticks");
  ppn_model_sim_fault(4, 4, 1, 0, 1);
  ppn_model_sim_fault_end(1, 0);
  ppn_model_sim_run(4);
  result("fault_small tile 4 misroute ended on its first tick: no route error", ppn_model_sim_counter(1) == 0,
         "route errors");
}

// faults on the sweep image with outcomes that follow from the schedule alone
static void run_sweep_faults(void) {
  char detail[256];
  if (ppn_model_load(case_path("sweep.txt"))) return;

  // router 5 drops everything: tile 5 sees only omissions, in delivery order
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ppn_model_sim_fault(1, 21, 2, 0, 1);
  ppn_model_sim_run(5);
  int list[64], order[64], count = 0;
  for (int k = 0; k < ppn_model_msg_count(0); k++)
    if (ppn_model_msg(0, k, 1) == 5) list[count++] = k;
  for (int i = 1; i < count; i++)
    for (int j = i; j > 0 && ppn_model_msg(0, list[j], 5) < ppn_model_msg(0, list[j - 1], 5); j--) {
      int swap = list[j];
      list[j] = list[j - 1];
      list[j - 1] = swap;
    }
  // nothing arrives, so each tick decides the first expectation in list order whose head window has closed
  int done[64] = {0}, decided = 0;
  for (int tick = 0; decided < count; tick++)
    for (int i = 0; i < count; i++)
      if (!done[i] && tick >= ppn_model_msg(0, list[i], 5) - ppn_model_msg(0, list[i], 3)) {
        done[i] = 1;
        order[decided++] = list[i];
        break;
      }
  uint64_t expect[8] = {0};
  int records_ok = ppn_model_sim_results(2, 5, 1) == count && ppn_model_sim_overflow(2, 5) == count - 12;
  for (int i = 0; i < 12; i++) {
    uint32_t record = record_of(msg_route(0, order[i]), ppn_model_msg(0, order[i], 0), 1);
    if ((uint32_t)ppn_model_sim_record(2, 5, i) != record) records_ok = 0;
    pack_bits(expect, 144 + 30 * i, 30, record);
  }
  expect[0] = (uint64_t)(count - 12) << 8 | 12ull << 16;
  int report_ok = 1;
  for (int w = 0; w < 8; w++)
    if ((uint64_t)ppn_model_sim_report(3, 5, w) != expect[w]) report_ok = 0;
  snprintf(detail, sizeof detail, "%d expectations, %d omissions, overflow %d", count,
           ppn_model_sim_results(2, 5, 1), ppn_model_sim_overflow(2, 5));
  result("sweep router 5 drop: tile 5 records its first twelve omissions, one a tick", records_ok, detail);
  result("sweep router 5 drop: tile 5's next report carries them", report_ok && ppn_model_sim_report_taken(3, 5) == 3,
         "report words");
  result("sweep router 5 drop: named in cycle 3 as omission and fenced",
         ppn_model_sim_detect_cycle() == 2 && ppn_model_sim_local_cycle() == 3 && ppn_model_sim_eval(3, 0) == 1 &&
             ppn_model_sim_eval(3, 2) == 21 && ppn_model_sim_eval(3, 5) == 1 && ppn_model_sim_eval(3, 6) == 1 &&
             ppn_model_sim_fenced(3, 21) == 1 && ppn_model_sim_eval(4, 0) == 0,
         "diagnosis");

  // tile 7 stopped for one, two and three cycles: held evaluations while it is silent, then its stopped report
  for (int stops = 1; stops <= 3; stops++) {
    ppn_model_stim_clear();
    ppn_model_sim_clear();
    for (int c = 2; c < 2 + stops; c++) {
      ppn_model_stim_loss(7, c, 0);
      ppn_model_stim_loss(7, c, 1);
    }
    ppn_model_sim_run(12);
    const int rejoin = 3 + stops;
    int stop_ok = 1, quiet = 1, held_ok = 1, report_ok = 1;
    for (int c = 0; c < 12; c++) {
      if (ppn_model_sim_tile(c, 7, 1) != (c >= 3 && c < rejoin)) stop_ok = 0;
      if (ppn_model_sim_eval(c, 0) != 0 || ppn_model_sim_log_count() != 0) quiet = 0;
      for (int r = 0; r < 80; r++)
        if (ppn_model_sim_fenced(c, r) || ppn_model_sim_suspicion(c, r)) quiet = 0;
      for (int t = 0; t < 16; t++)
        if (ppn_model_sim_tile(c, t, 2)) quiet = 0;
      // omissions of the first stopped cycle are counted at evaluation 4, and held while tile 7 stays silent
      if (ppn_model_sim_eval(c, 7) != (c >= 4 && c < rejoin)) held_ok = 0;
      int sent = ppn_model_sim_report_copy(c, 7, 0) >= 0 || ppn_model_sim_report_copy(c, 7, 1) >= 0;
      if (sent != !(c >= 3 && c < rejoin)) report_ok = 0;
    }
    uint64_t word0 = (uint64_t)ppn_model_sim_report(rejoin, 7, 0);
    if (!(word0 >> 20 & 1) || (word0 >> 16 & 15) || ppn_model_sim_report(rejoin, 7, 1) ||
        ppn_model_sim_report(rejoin, 7, 2) || !ppn_model_sim_report_taken(rejoin, 7))
      report_ok = 0;
    if ((uint64_t)ppn_model_sim_report(rejoin + 1, 7, 0) >> 20 & 1) report_ok = 0;
    snprintf(detail, sizeof detail, "stop %d quiet %d held %d report %d (word 0 0x%llx)", stop_ok, quiet, held_ok,
             report_ok, (unsigned long long)word0);
    char name[160];
    snprintf(name, sizeof name,
             "sweep both decision copies to tile 7 lost %d cycles in a row: stopped, held, stopped bit, never charged",
             stops);
    result(name, stop_ok && quiet && held_ok && report_ok, detail);
  }

  // a drop on tile 3's injection silences it: evaluations 3 and 4 are held and tile 3 is named in cycle 5
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ppn_model_sim_fault(1, 3, 2, 0, 1);
  ppn_model_sim_run(8);
  snprintf(detail, sizeof detail, "held %d %d %d %d, cycle 5 kind %d id %d", ppn_model_sim_eval(2, 7),
           ppn_model_sim_eval(3, 7), ppn_model_sim_eval(4, 7), ppn_model_sim_eval(5, 7), ppn_model_sim_eval(5, 0),
           ppn_model_sim_eval(5, 2));
  result("sweep drop on tile 3: silent, held twice, named and fenced in cycle 5",
         !ppn_model_sim_eval(2, 7) && ppn_model_sim_eval(3, 7) && ppn_model_sim_eval(4, 7) && !ppn_model_sim_eval(5, 7) &&
             ppn_model_sim_eval(5, 0) == 1 && ppn_model_sim_eval(5, 2) == 3 && ppn_model_sim_fenced(5, 3),
         detail);

  // FENCE_SET and FENCE_CLEAR of a healthy link on quiet ticks: logged as manual, nothing charged, nothing named
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ppn_model_sim_action(1, Link45, 2, 255);
  ppn_model_sim_action(0, Link45, 4, 255);
  ppn_model_sim_run(14);
  int fence_ok = ppn_model_sim_fenced(2, Link45) && ppn_model_sim_fenced(3, Link45) && !ppn_model_sim_fenced(4, Link45);
  int unnamed = ppn_model_sim_log_count() == 1 && ppn_model_sim_log(0, 0) == 7 && ppn_model_sim_log(0, 1) == Link45 &&
              ppn_model_sim_log(0, 2) == 2;
  int failures = 0;
  for (int c = 0; c < 14; c++) {
    if (ppn_model_sim_eval(c, 0)) unnamed = 0;
    for (int r = 0; r < 80; r++)
      if (ppn_model_sim_suspicion(c, r) || (c > 4 && ppn_model_sim_fenced(c, r))) unnamed = 0;
    for (int t = 0; t < 16; t++) failures += c >= 5 ? ppn_model_sim_results(c, t, 1) : 0;
  }
  snprintf(detail, sizeof detail, "fence %d quiet %d, log %d entries, %d omissions after the clear", fence_ok, unnamed,
           ppn_model_sim_log_count(), failures);
  result("sweep manual fence of link 4>5 for two cycles, cleared: no charge, no name, one manual log entry",
         fence_ok && unnamed && failures == 0, detail);

  // the same clear with the link still dead: omissions from cycle 5 on name it again at evaluation 6
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ppn_model_sim_fault(1, Link45, 2, 0, 1);
  ppn_model_sim_action(0, Link45, 4, 255);
  ppn_model_sim_run(10);
  int renamed = ppn_model_sim_eval(3, 0) == 1 && ppn_model_sim_eval(3, 2) == Link45 && ppn_model_sim_eval(6, 0) == 1 &&
                ppn_model_sim_eval(6, 2) == Link45 && ppn_model_sim_fenced(6, Link45) && !ppn_model_sim_fenced(5, Link45);
  for (int c = 4; c < 6; c++)
    if (ppn_model_sim_eval(c, 0) || ppn_model_sim_suspicion(c, Link45)) renamed = 0;
  int log_ok = ppn_model_sim_log_count() == 2 && ppn_model_sim_log(0, 2) == 3 && ppn_model_sim_log(1, 0) == 1 &&
               ppn_model_sim_log(1, 1) == Link45 && ppn_model_sim_log(1, 2) == 6;
  snprintf(detail, sizeof detail, "names in 3 %d/%d and 6 %d/%d, log %d entries", ppn_model_sim_eval(3, 0),
           ppn_model_sim_eval(3, 2), ppn_model_sim_eval(6, 0), ppn_model_sim_eval(6, 2), ppn_model_sim_log_count());
  result("sweep drop on link 4>5, fence cleared in cycle 4: masked through cycle 5, named and fenced again in cycle 6",
         renamed && log_ok, detail);

  // a FENCE_CLEAR that completes two ticks before the name's fence would rise meets the name: the
  // fence is never seen, the link is masked for two boundaries and named again only from later omissions
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ppn_model_sim_fault(1, Link45, 2, 0, 1);
  int len = ppn_model_cycle_len();
  long long meet = 3LL * len + ppn_model_eval_tick() + 96 + 1 - 2;
  int lift_cycle = (int)((meet + 2) / len);
  ppn_model_sim_action(0, Link45, (int)(meet / len), (int)(meet % len));
  ppn_model_sim_run(12);
  int met = ppn_model_sim_eval(3, 0) == 1 && ppn_model_sim_eval(3, 2) == Link45;
  int again = -1;
  for (int c = 3; c < 12; c++) {
    if (c <= lift_cycle + 1 && ppn_model_sim_fenced(c, Link45)) met = 0;
    if (c > 3 && c <= lift_cycle + 1 && (ppn_model_sim_eval(c, 0) || ppn_model_sim_suspicion(c, Link45))) met = 0;
    if (c > lift_cycle + 1 && again < 0 && ppn_model_sim_eval(c, 0) == 1 && ppn_model_sim_eval(c, 2) == Link45) again = c;
  }
  int refenced = again > 0 && again < 11 && (ppn_model_sim_fenced(again, Link45) || ppn_model_sim_fenced(again + 1, Link45));
  int met_log = ppn_model_sim_log_count() == 2 && ppn_model_sim_log(0, 1) == Link45 && ppn_model_sim_log(1, 1) == Link45;
  snprintf(detail, sizeof detail, "lift in cycle %d, named again at evaluation %d, log %d entries", lift_cycle, again,
           ppn_model_sim_log_count());
  result("sweep drop on link 4>5, FENCE_CLEAR meets its name: never fenced, masked two boundaries, named again later",
         met && refenced && met_log, detail);

  // one-flit faults at ticks of report, probe and decision traffic fence and stop nothing
  const int ticks[] = {20, 120, 180};
  int quiet = 1, hits = 0;
  ppn_model_stim_clear();
  for (int kind = 1; kind <= 4 && quiet; kind++)
    for (int site = 0; site < 80 && quiet; site++)
      for (size_t k = 0; k < sizeof ticks / sizeof ticks[0]; k++) {
        ppn_model_sim_clear();
        ppn_model_sim_fault(kind, site, 2, ticks[k], 0);
        ppn_model_sim_run(5);
        if (ppn_model_sim_detect_cycle() >= 0) hits++;
        for (int c = 0; c < 5; c++) {
          if (ppn_model_sim_eval(c, 0)) quiet = 0;
          for (int t = 0; t < 16; t++)
            if (ppn_model_sim_tile(c, t, 1) || ppn_model_sim_tile(c, t, 2) || ppn_model_sim_tile(c, t, 3)) quiet = 0;
        }
        if (!quiet) {
          snprintf(detail, sizeof detail, "kind %d site %d tick %d", kind, site, ticks[k]);
          break;
        }
      }
  if (quiet) snprintf(detail, sizeof detail, "%d of 960 detected", hits);
  result("sweep one-flit faults name, fence and stop nothing", quiet && hits > 0, detail);
}

// every permanent fault on the sweep image, against the targets of the requirements
static void run_sweep_targets(void) {
  if (ppn_model_load(case_path("sweep.txt"))) return;
  const int start = 2, cycles = 11;
  int faults = 0, detected = 0, exact = 0, grouped = 0;
  for (int kind = 1; kind <= 4; kind++)
    for (int site = 0; site < 80; site++) {
      ppn_model_stim_clear();
      ppn_model_sim_clear();
      ppn_model_sim_fault(kind, site, start, 0, 1);
      ppn_model_sim_run(cycles);
      faults++;
      int detect = ppn_model_sim_detect_cycle();
      if (detect >= start && detect - start <= 1) detected++;
      for (int c = start; c < cycles; c++) {
        int how = ppn_model_sim_eval(c, 0);
        if (!how) continue;
        if (how == 1 && ppn_model_sim_eval(c, 2) == site && c - start <= 7) exact++;
        if (how == 2 && ppn_model_sim_eval(c, 1) <= 3) grouped++;
        break;
      }
    }
  char detail[160];
  snprintf(detail, sizeof detail, "%d faults: %d detected within two cycles, %d named exactly within eight, %d groups",
           faults, detected, exact, grouped);
  printf("sweep prediction: %s\n", detail);
  result("sweep prediction: at least 99% detected within two cycles", detected * 100 >= faults * 99, detail);
  result("sweep prediction: at least 90% localized exactly within eight, the rest in groups of three",
         exact * 100 >= faults * 90 && exact + grouped == faults, detail);
}

// mode sequence on agree.txt: bit 0 of the context selects mode 1, tile 3's cut-off tick is 39,
// the branch instant 600
static void run_mode_sequence(void) {
  char detail[256];
  if (ppn_model_load(case_path("agree.txt"))) {
    result("agree loads", 0, ppn_model_error());
    return;
  }
  const int cycles = 9;
  int first_report_3 = -1;
  for (int k = 0; k < ppn_model_msg_count(0); k++)
    if (ppn_model_msg(0, k, 7) == 3 && ppn_model_msg(0, k, 0) == 3 &&
        (first_report_3 < 0 || ppn_model_msg(0, k, 4) < first_report_3))
      first_report_3 = ppn_model_msg(0, k, 4);
  result("agree tile 3 cut-off tick 39, branch 600", first_report_3 == 39 && ppn_model_branch_instant(0) == 600,
         "image changed");

  struct {
    const char *name;
    int events[3][4];
    int losses[2][3];
    int modes[9];
    int tile;
    int tile_modes[9];
  } runs[] = {
      {"event on the cut-off tick counts in that cycle",
       {{3, 1, 2, 39}, {3, 0, 5, 40}, {-1}},
       {{-1}},
       {0, 0, 0, 1, 1, 1, 1, 0, 0},
       3,
       {0, 0, 0, 1, 1, 1, 1, 0, 0}},
      {"event a tick after the cut-off waits a cycle",
       {{3, 1, 2, 40}, {-1}},
       {{-1}},
       {0, 0, 0, 0, 1, 1, 1, 1, 1},
       3,
       {0, 0, 0, 0, 1, 1, 1, 1, 1}},
      {"event on the branch instant lands a cycle later on every tile",
       {{9, 1, 2, 600}, {-1}},
       {{-1}},
       {0, 0, 0, 0, 1, 1, 1, 1, 1},
       9,
       {0, 0, 0, 0, 1, 1, 1, 1, 1}},
      {"both copies lost: stop for one cycle, then rejoin",
       {{-1}},
       {{7, 3, 0}, {7, 3, 1}},
       {0, 0, 0, 0, 0, 0, 0, 0, 0},
       7,
       {0, 0, 0, 0, -1, 0, 0, 0, 0}},
      {"one copy lost: no stop",
       {{-1}},
       {{7, 3, 1}, {-1}},
       {0, 0, 0, 0, 0, 0, 0, 0, 0},
       7,
       {0, 0, 0, 0, 0, 0, 0, 0, 0}},
      {"a stopped tile's events miss the context",
       {{7, 1, 4, 0}, {7, 0, 5, 0}, {-1}},
       {{7, 3, 0}, {7, 3, 1}},
       {0, 0, 0, 0, 0, 0, 0, 0, 0},
       7,
       {0, 0, 0, 0, -1, 0, 0, 0, 0}},
      {"the same events from a running tile switch the mode",
       {{7, 1, 4, 0}, {7, 0, 5, 0}, {-1}},
       {{-1}},
       {0, 0, 0, 0, 0, 1, 0, 0, 0},
       7,
       {0, 0, 0, 0, 0, 1, 0, 0, 0}},
      {"a tile that missed a switch rejoins in the network's mode",
       {{3, 1, 2, 0}, {-1}},
       {{12, 2, 0}, {12, 2, 1}},
       {0, 0, 0, 1, 1, 1, 1, 1, 1},
       12,
       {0, 0, 0, -1, 1, 1, 1, 1, 1}},
  };
  for (size_t r = 0; r < sizeof runs / sizeof runs[0]; r++) {
    ppn_model_stim_clear();
    for (int e = 0; e < 3 && runs[r].events[e][0] >= 0; e++)
      ppn_model_stim_event(runs[r].events[e][0], runs[r].events[e][1], runs[r].events[e][2], runs[r].events[e][3]);
    for (int l = 0; l < 2 && runs[r].losses[l][0] >= 0; l++)
      ppn_model_stim_loss(runs[r].losses[l][0], runs[r].losses[l][1], runs[r].losses[l][2]);
    int ok = ppn_model_mode_run(cycles) == 0;
    char got[64] = "", got_tile[64] = "";
    for (int c = 0; c < cycles; c++) {
      if (ppn_model_mode_of(c) != runs[r].modes[c]) ok = 0;
      if (ppn_model_mode_tile(c, runs[r].tile) != runs[r].tile_modes[c]) ok = 0;
      snprintf(got + strlen(got), sizeof got - strlen(got), "%d", ppn_model_mode_of(c));
      snprintf(got_tile + strlen(got_tile), sizeof got_tile - strlen(got_tile), "%d ",
               ppn_model_mode_tile(c, runs[r].tile));
    }
    char name[160];
    snprintf(name, sizeof name, "mode sequence: %s", runs[r].name);
    snprintf(detail, sizeof detail, "network %s, tile %d: %s", got, runs[r].tile, got_tile);
    result(name, ok, detail);

    // the flit-level simulation must agree with the message-level run
    ppn_model_sim_clear();
    int same = ppn_model_sim_run(cycles) == 0;
    for (int c = 0; c < cycles && same; c++) {
      if (ppn_model_sim_mode(c) != ppn_model_mode_of(c) || ppn_model_sim_context(c) != ppn_model_mode_context(c))
        same = 0;
      for (int t = 0; t < 16; t++)
        if (ppn_model_sim_tile(c, t, 0) != ppn_model_mode_tile(c, t)) same = 0;
    }
    snprintf(name, sizeof name, "flit simulation agrees: %s", runs[r].name);
    result(name, same, "modes or stops differ");
  }
}

// modes.txt: context bit 0 slack, 1 power, 4 link 1>2, 5 router 6, 6 spare link 13>14, in that priority
enum { ModesLink = 34, ModesRouter = 6, ModesSpare = 52, ModesCycles = 12 };

static int modes_target(int context) {
  if (context & 0x10) return 4;
  if (context & 0x20) return 5;
  if (context & 0x40) return 6;
  return context & 3;
}

static void run_modes_image(void) {
  char detail[256];
  if (ppn_model_load(case_path("modes.txt"))) {
    result("modes loads", 0, ppn_model_error());
    return;
  }
  snprintf(detail, sizeof detail, "cycle %d eval %d", ppn_model_cycle_len(), ppn_model_eval_tick());
  result("modes cycle 320 and eval tick 162", ppn_model_cycle_len() == 320 && ppn_model_eval_tick() == 162, detail);

  int chain_ok = ppn_model_next_mode(7, 0) < 0;
  int branch_ok = 1;
  for (int m = 0; m < 7; m++) {
    if (ppn_model_branch_instant(m) != 320 - 16 - 4 * 7) branch_ok = 0;
    for (int context = 0; context < 256; context++)
      if (ppn_model_next_mode(m, context) != modes_target(context)) chain_ok = 0;
  }
  result("modes chain: fault bits first, then slack and power, in every mode", chain_ok, "a target differs");
  result("modes branch instant on the rule 4 limit for seven entries", branch_ok, "not 276");

  // every message's path from its head word, by the walker of this file
  int spare_used = 0, link_used = 0, router_used = 0, link_detour = 0, router_detour = 0;
  int kinds[7][5];
  memset(kinds, 0, sizeof kinds);
  int walk_ok = 1;
  for (int m = 0; m < 7; m++)
    for (int k = 0; k < ppn_model_msg_count(m); k++) {
      int src = ppn_model_msg(m, k, 0);
      int dst = ppn_model_msg(m, k, 1);
      int kind = ppn_model_msg(m, k, 7);
      unsigned route = (unsigned)(ppn_model_head(m, k, 0) & 0x3FFFFFF);
      rset_t path;
      if (route_path(src, route, &path) != dst) walk_ok = 0;
      kinds[m][kind]++;
      if (rs_has(&path, ModesSpare)) spare_used++;
      if (m == 0 && rs_has(&path, ModesLink)) link_used++;
      if (m == 0 && rs_has(&path, 16 + ModesRouter)) router_used++;
      if (m == 4 && rs_has(&path, ModesLink)) link_detour++;
      if (m == 5 && rs_has(&path, 16 + ModesRouter) &&
          !((kind == 3 && src == ModesRouter) || (kind == 4 && dst == ModesRouter)))
        router_detour++;
    }
  result("modes every route ends at its destination", walk_ok, "a route leaves its message");
  snprintf(detail, sizeof detail, "%d messages cross link 13>14", spare_used);
  result("modes no message of any mode crosses the spare link", spare_used == 0, detail);
  snprintf(detail, sizeof detail, "mode 0: %d over link 1>2, %d through router 6", link_used, router_used);
  result("modes mode 0 uses link 1>2 and router 6", link_used > 0 && router_used > 0, detail);
  snprintf(detail, sizeof detail, "mode 4: %d over link 1>2; mode 5: %d through router 6", link_detour, router_detour);
  result("modes detours keep off their resource, except tile 6's own copies in mode 5",
         link_detour == 0 && router_detour == 0, detail);
  int counts_ok = kinds[0][2] == 240;
  for (int m = 0; m < 7; m++) {
    if (kinds[m][3] != 30 || kinds[m][4] != 30 || kinds[m][1] != (m == 5 ? 14 : 15) || kinds[m][0] < 16) counts_ok = 0;
    if (m && kinds[m][2]) counts_ok = 0;
  }
  snprintf(detail, sizeof detail, "mode 0: %d probes, %d reports, %d decisions, %d syncs, %d data", kinds[0][2],
           kinds[0][3], kinds[0][4], kinds[0][1], kinds[0][0]);
  result("modes every mode has 30 report and 30 decision copies, syncs and data; probes in mode 0", counts_ok,
         detail);
}

// message-level mode sequence on modes.txt, worked out from the chain above
static void run_modes_sequence(void) {
  if (ppn_model_load(case_path("modes.txt"))) return;
  int cutoff3 = -1;
  for (int k = 0; k < ppn_model_msg_count(0); k++)
    if (ppn_model_msg(0, k, 7) == 3 && ppn_model_msg(0, k, 0) == 3 &&
        (cutoff3 < 0 || ppn_model_msg(0, k, 4) < cutoff3))
      cutoff3 = ppn_model_msg(0, k, 4);
  struct {
    const char *name;
    int events[4][4];
    int modes[ModesCycles];
  } runs[] = {
      {"slack, then power, then both clear",
       {{3, 1, 1, 0}, {12, 2, 3, 0}, {3, 0, 5, 0}, {12, 0, 7, 0}},
       {0, 0, 1, 1, 3, 3, 2, 2, 0, 0, 0, 0}},
      {"slack on the cut-off tick and cleared a tick later",
       {{3, 1, 2, -1}, {3, 0, 2, -2}, {-1}},
       {0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0}},
      {"slack a tick after the cut-off counts in the next cycle",
       {{3, 1, 2, -2}, {3, 0, 3, -2}, {-1}},
       {0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0}},
      {"power on the branch instant counts in the next cycle",
       {{9, 2, 2, 276}, {9, 0, 3, 276}, {-1}},
       {0, 0, 0, 0, 2, 0, 0, 0, 0, 0, 0, 0}},
  };
  for (size_t r = 0; r < sizeof runs / sizeof runs[0]; r++) {
    ppn_model_stim_clear();
    for (int e = 0; e < 4 && runs[r].events[e][0] >= 0; e++) {
      int tick = runs[r].events[e][3];
      if (tick == -1) tick = cutoff3;
      if (tick == -2) tick = cutoff3 + 1;
      ppn_model_stim_event(runs[r].events[e][0], runs[r].events[e][1], runs[r].events[e][2], tick);
    }
    int ok = ppn_model_mode_run(ModesCycles) == 0;
    char got[64] = "";
    for (int c = 0; c < ModesCycles; c++) {
      if (ppn_model_mode_of(c) != runs[r].modes[c]) ok = 0;
      for (int t = 0; t < 16; t++)
        if (ppn_model_mode_tile(c, t) != runs[r].modes[c]) ok = 0;
      snprintf(got + strlen(got), sizeof got - strlen(got), "%d", ppn_model_mode_of(c));
    }
    char name[160];
    snprintf(name, sizeof name, "modes sequence: %s", runs[r].name);
    result(name, ok, got);
  }

  // a tile that missed the start is stopped until the first decision it can hear and then takes that decision's
  // mode; its events stay out of the context until its first running cycle
  ppn_model_stim_clear();
  ppn_model_stim_unstarted(7, 4);
  ppn_model_stim_event(7, 1, 1, 0);
  ppn_model_stim_event(3, 1, 3, 0);
  ppn_model_stim_event(3, 0, 4, 0);
  int ok = ppn_model_mode_run(ModesCycles) == 0;
  const int net[ModesCycles] = {0, 0, 0, 0, 1, 0, 1, 1, 1, 1, 1, 1};
  const int late[ModesCycles] = {-1, -1, -1, -1, -1, 0, 1, 1, 1, 1, 1, 1};
  char got[96] = "";
  for (int c = 0; c < ModesCycles; c++) {
    if (ppn_model_mode_of(c) != net[c] || ppn_model_mode_tile(c, 7) != late[c]) ok = 0;
    for (int t = 0; t < 16; t++)
      if (t != 7 && ppn_model_mode_tile(c, t) != net[c]) ok = 0;
    snprintf(got + strlen(got), sizeof got - strlen(got), "%d/%d ", ppn_model_mode_of(c), ppn_model_mode_tile(c, 7));
  }
  result("modes sequence: a tile that missed the start joins after the first decision it hears", ok, got);
}

// The detours that the top-level detour tests expect: a link is named in cycle 3, the cycle after the fault. Router
// 6 takes both report copies of tile 6, so tile 6 is silent while its omissions are counted, evaluations 3 and 4 are
// held and router 6 is named in cycle 5. The detour mode runs from the second cycle after the name.
static void run_modes_detours(void) {
  if (ppn_model_load(case_path("modes.txt"))) return;
  struct {
    const char *name;
    int site;
    int code;
    int mode;
    int failures;
    int named;
  } runs[] = {
      {"drop on link 1>2", ModesLink, 0x10, 4, 0, 3},
      {"drop on router 6", 16 + ModesRouter, 0x20, 5, 2, 5},
  };
  for (size_t r = 0; r < sizeof runs / sizeof runs[0]; r++) {
    const int named = runs[r].named;
    const int detour = named + 2;
    ppn_model_stim_clear();
    ppn_model_sim_clear();
    ppn_model_sim_fault_code(runs[r].site, runs[r].code);
    int ok = ppn_model_sim_fault(1, runs[r].site, 2, 0, 1) == 0 && ppn_model_sim_run(detour + 5) == 0;
    char detail[256];
    for (int c = 2; c < named; c++)
      if (ppn_model_sim_eval(c, 0) != 0 || ppn_model_sim_eval(c, 7) != (c > 2)) ok = 0;
    ok = ok && ppn_model_sim_eval(named, 0) == 1 && ppn_model_sim_eval(named, 2) == runs[r].site &&
         ppn_model_sim_eval(named, 5) == 1 && ppn_model_sim_eval(named, 6) == 1 &&
         ppn_model_sim_fenced(named, runs[r].site) && ppn_model_sim_log_count() == 1 &&
         ppn_model_sim_log(0, 0) == 1 && ppn_model_sim_log(0, 1) == runs[r].site && ppn_model_sim_log(0, 2) == named;
    snprintf(detail, sizeof detail, "cycle %d: kind %d id %d class %d fence %d", named, ppn_model_sim_eval(named, 0),
             ppn_model_sim_eval(named, 2), ppn_model_sim_eval(named, 5), ppn_model_sim_eval(named, 6));
    char name[160];
    snprintf(name, sizeof name, "modes %s: named as an omission, fenced and logged in cycle %d", runs[r].name, named);
    result(name, ok, detail);

    int modes_ok = ppn_model_sim_context(named + 1) == runs[r].code;
    int failures = 0, stray = 0;
    for (int c = 0; c < detour + 5; c++) {
      int want = c < detour ? 0 : runs[r].mode;
      if (ppn_model_sim_mode(c) != want) modes_ok = 0;
      for (int t = 0; t < 16; t++) {
        int stopped = ppn_model_sim_tile(c, t, 1);
        if (c >= detour && stopped != (runs[r].mode == 5 && t == ModesRouter)) modes_ok = 0;
        if (c >= detour && !stopped && ppn_model_sim_tile(c, t, 0) != runs[r].mode) modes_ok = 0;
        if (c < detour) continue;
        for (int k = 1; k < 5; k++) {
          int count = ppn_model_sim_results(c, t, k);
          failures += count;
          if (count && !(k == 1 && (t == 5 || t == 10))) stray += count;
        }
      }
    }
    snprintf(detail, sizeof detail, "context %d, %d failures from cycle %d (%d not at an attachment)",
             ppn_model_sim_context(named + 1), failures, detour, stray);
    snprintf(name, sizeof name, "modes %s: every running tile in mode %d from cycle %d", runs[r].name, runs[r].mode,
             detour);
    result(name, modes_ok && failures == 5 * runs[r].failures && stray == 0, detail);
  }
}

// the diagnosis algorithm on reports written here
static void diag_report(const uint32_t *records, int count, uint64_t good_lo, uint64_t good_hi) {
  uint64_t words[8] = {0};
  words[0] = (uint64_t)count << 16;
  words[1] = good_lo;
  words[2] = good_hi & 0xFFFF;
  for (int i = 0; i < count; i++) pack_bits(words, 144 + 30 * i, 30, records[i]);
  for (int w = 0; w < 8; w++) ppn_model_diag_word(w, (long long)words[w]);
}

static void diag_stopped_report(void) {
  ppn_model_diag_word(0, 1ll << 20);
  for (int w = 1; w < 8; w++) ppn_model_diag_word(w, 0);
}

// every tile's report taken, empty where the test wrote none, then the evaluation
static int diag_close(int silent) {
  diag_report(NULL, 0, 0, 0);
  for (int t = 0; t < 16; t++)
    if (t != silent) ppn_model_diag_take(t);
  return ppn_model_diag_evaluate();
}

static int diag_all(const int *list, int count, int value) {
  for (int i = 0; i < count; i++)
    if (ppn_model_diag_suspicion(list[i]) != value) return 0;
  return 1;
}

// path of route 0x31 from tile 4: tile 4, routers 4, 5, 6, links 4>5 and 5>6
static const int path_a[6] = {4, 20, 21, 22, Link45, Link56};

static void run_diag(void) {
  char detail[256];
  const uint32_t omit = record_of(RouteA, 4, 1);
  ppn_model_diag_reset(1, 1, 4, 2);
  int kinds = 0;
  for (int c = 0; c < 4; c++) {
    diag_report(&omit, 1, 0, 0);
    ppn_model_diag_take(6);
    kinds = kinds * 4 + diag_close(-1);
  }
  result("diag four cycles of one record: every resource on the path at 4", diag_all(path_a, 6, 4), "suspicion");
  snprintf(detail, sizeof detail, "kinds %x, group %d %d %d %d", kinds, ppn_model_diag_out(1), ppn_model_diag_out(2),
           ppn_model_diag_out(3), ppn_model_diag_out(4));
  result("diag equal suspicion gives the group of the three lowest ids",
         kinds == 2 && ppn_model_diag_out(0) == 2 && ppn_model_diag_out(1) == 3 && ppn_model_diag_out(2) == 4 &&
             ppn_model_diag_out(3) == 20 && ppn_model_diag_out(4) == 21,
         detail);

  // good paths clear everything but link 4>5, which then leads by two
  uint64_t lo = 0, hi = 0;
  for (int i = 0; i < 6; i++)
    if (path_a[i] != Link45) {
      if (path_a[i] < 64)
        lo |= 1ull << path_a[i];
      else
        hi |= 1ull << (path_a[i] - 64);
    }
  diag_report(&omit, 1, lo, hi);
  ppn_model_diag_take(6);
  int second = ppn_model_diag_take(6);
  diag_close(-1);
  snprintf(detail, sizeof detail, "kind %d id %d class %d, s %d and %d", ppn_model_diag_out(0), ppn_model_diag_out(2),
           ppn_model_diag_out(5), ppn_model_diag_suspicion(Link45), ppn_model_diag_suspicion(4));
  result("diag a second copy of a tile is ignored", second == 0, "taken twice");
  result("diag link 4>5 rises to 5, the rest decay to 3, link named as omission, others cleared",
         ppn_model_diag_out(0) == 1 && ppn_model_diag_out(2) == Link45 && ppn_model_diag_out(5) == 1 &&
             ppn_model_diag_suspicion(Link45) == 5 && ppn_model_diag_suspicion(4) == 0 &&
             ppn_model_diag_suspicion(22) == 0,
         detail);

  // a fenced resource freezes and blocks records over it; route zero charges nothing
  ppn_model_diag_fence(Link45, 1);
  uint32_t records[3] = {omit, record_of(0, 9, 4), record_of(RouteB, 1, 2)};
  diag_report(records, 3, 0, 0);
  ppn_model_diag_take(6);
  diag_close(-1);
  snprintf(detail, sizeof detail, "s link %d, router 5 %d, router 1 %d, tile 9 %d", ppn_model_diag_suspicion(Link45),
           ppn_model_diag_suspicion(21), ppn_model_diag_suspicion(17), ppn_model_diag_suspicion(9));
  result("diag fenced link frozen, record over it ignored, route zero ignored, B's path charged",
         ppn_model_diag_suspicion(Link45) == 5 && ppn_model_diag_suspicion(4) == 0 &&
             ppn_model_diag_suspicion(9) == 0 && ppn_model_diag_suspicion(17) == 1 &&
             ppn_model_diag_suspicion(21) == 1 && ppn_model_diag_charged(Link56) == 1 &&
             ppn_model_diag_charged(Link45) == 0 && ppn_model_diag_out(0) == 0,
         detail);

  // weight 15 and twenty-four records saturate at 255, and a decay of 3 takes 3 off
  ppn_model_diag_reset(15, 3, 4, 2);
  uint32_t many[12];
  for (int i = 0; i < 12; i++) many[i] = omit;
  diag_report(many, 12, 0, 0);
  ppn_model_diag_take(6);
  diag_report(many, 12, 0, 0);
  ppn_model_diag_take(7);
  diag_close(-1);
  int saturated = ppn_model_diag_suspicion(Link45) == 255;
  diag_close(-1);
  snprintf(detail, sizeof detail, "s %d", ppn_model_diag_suspicion(Link45));
  result("diag saturates at 255 and decays by DIAG_DECAY", saturated && ppn_model_diag_suspicion(Link45) == 252 &&
                                                              ppn_model_diag_out(0) == 2,
         detail);
}

// The stopped bit vouches for its source: the path of tile 4's omitted message is treated as good whether the
// stopped report comes before or after the records. Without the bit the same records name or group.
static void run_diag_stopped(void) {
  char detail[256];
  const uint32_t omit = record_of(RouteA, 4, 1);
  const uint32_t other = record_of(RouteB, 1, 1);
  int kinds = 0;
  ppn_model_diag_reset(1, 1, 4, 2);
  for (int c = 0; c < 6; c++) {
    uint32_t both[2] = {omit, other};
    if (c & 1) {
      diag_stopped_report();
      ppn_model_diag_take(4);
    }
    diag_report(both, c < 4 ? 1 : 2, 0, 0);
    ppn_model_diag_take(6);
    if (!(c & 1)) {
      diag_stopped_report();
      ppn_model_diag_take(4);
    }
    kinds = kinds * 4 + diag_close(-1);
  }
  snprintf(detail, sizeof detail, "kinds %x, s router 4 %d link 4>5 %d router 1 %d, charged link 4>5 %d", kinds,
           ppn_model_diag_suspicion(20), ppn_model_diag_suspicion(Link45), ppn_model_diag_suspicion(17),
           ppn_model_diag_charged(Link45));
  result("diag stopped bit: the source's charged path stays at zero in either order, another source is charged",
         kinds == 0 && diag_all(path_a, 6, 0) && ppn_model_diag_suspicion(17) == 2 &&
             ppn_model_diag_charged(Link45) == 1,
         detail);

  kinds = 0;
  ppn_model_diag_reset(1, 1, 4, 2);
  for (int c = 0; c < 4; c++) {
    diag_report(&omit, 1, 0, 0);
    ppn_model_diag_take(6);
    diag_report(NULL, 0, 0, 0);
    ppn_model_diag_take(4);
    kinds = kinds * 4 + diag_close(-1);
  }
  snprintf(detail, sizeof detail, "kinds %x", kinds);
  result("diag without the stopped bit the same records reach the threshold", kinds == 2 && diag_all(path_a, 6, 4),
         detail);
}

// A silent tile with charges holds the evaluation twice at most; counts, good flags and stops carry over.
static void run_diag_held(void) {
  char detail[256];
  const uint32_t omit = record_of(RouteA, 4, 1);
  int held = 0;
  int kinds = 0;
  ppn_model_diag_reset(1, 1, 4, 2);
  for (int c = 0; c < 3; c++) {
    diag_report(&omit, 1, 0, 0);
    ppn_model_diag_take(6);
    kinds = kinds * 4 + diag_close(4);
    held = held * 2 + ppn_model_diag_held();
    if (c < 2 && !diag_all(path_a, 6, 0)) held = -1;
  }
  snprintf(detail, sizeof detail, "held %x kinds %x, s link 4>5 %d", held, kinds, ppn_model_diag_suspicion(Link45));
  result("diag silent source: two evaluations held, the third applies the counts of three cycles",
         held == 6 && kinds == 0 && diag_all(path_a, 6, 3), detail);

  // tile 4 silent through a cycle without records first, so that its omissions count as a candidate's
  ppn_model_diag_reset(1, 1, 4, 2);
  diag_close(4);
  diag_report(&omit, 1, 0, 0);
  ppn_model_diag_take(6);
  diag_close(4);
  held = ppn_model_diag_held();
  diag_stopped_report();
  ppn_model_diag_take(4);
  diag_close(-1);
  held = held * 2 + ppn_model_diag_held();
  snprintf(detail, sizeof detail, "held %x, s link 4>5 %d", held, ppn_model_diag_suspicion(Link45));
  result("diag held evaluation: the stopped report of the next cycle vouches for the carried charges",
         held == 2 && diag_all(path_a, 6, 0) && ppn_model_diag_charged(Link45) == 1, detail);

  // a silent tile that no record names holds nothing
  diag_report(&omit, 1, 0, 0);
  ppn_model_diag_take(6);
  diag_close(9);
  held = ppn_model_diag_held();
  snprintf(detail, sizeof detail, "held %d, s link 4>5 %d", held, ppn_model_diag_suspicion(Link45));
  result("diag a silent tile without charges holds nothing", held == 0 && diag_all(path_a, 6, 1), detail);

  // good flags of the held cycle exonerate at the applied evaluation
  ppn_model_diag_reset(1, 1, 4, 2);
  diag_report(&omit, 1, 1ull << 20, 0);
  ppn_model_diag_take(6);
  diag_close(4);
  held = ppn_model_diag_held();
  diag_report(&omit, 1, 0, 0);
  ppn_model_diag_take(6);
  diag_close(-1);
  snprintf(detail, sizeof detail, "held %d, s router 4 %d link 4>5 %d", held, ppn_model_diag_suspicion(20),
           ppn_model_diag_suspicion(Link45));
  result("diag good flags of a held cycle carry into the applied evaluation",
         held == 1 && ppn_model_diag_suspicion(20) == 0 && ppn_model_diag_suspicion(Link45) == 2, detail);
}

// FENCE_CLEAR: suspicion zero, records over the resource dropped and the resource unranked until two boundaries
static void run_diag_clear(void) {
  char detail[256];
  const uint32_t omit = record_of(RouteA, 4, 1);
  uint32_t many[8];
  for (int i = 0; i < 8; i++) many[i] = omit;
  ppn_model_diag_reset(1, 1, 4, 2);
  int not_fenced = ppn_model_diag_clear(Link45);
  for (int c = 0; c < 2; c++) {
    diag_report(many, 8, 0, 0);
    ppn_model_diag_take(6);
    diag_close(-1);
  }
  ppn_model_diag_fence(Link45, 1);
  int frozen = ppn_model_diag_suspicion(Link45);
  int lifted = ppn_model_diag_clear(Link45);
  int zero = ppn_model_diag_suspicion(Link45);
  int kinds = 0;
  int quiet = 1;
  for (int c = 0; c < 2; c++) {
    diag_report(many, 8, 0, 0);
    ppn_model_diag_take(6);
    kinds = kinds * 4 + diag_close(-1);
    for (int i = 0; i < 6; i++)
      if (ppn_model_diag_charged(path_a[i])) quiet = 0;
    ppn_model_diag_boundary();
  }
  snprintf(detail, sizeof detail, "unfenced clear %d, frozen %d, lifted %d, zero %d, kinds %x, quiet %d", not_fenced,
           frozen, lifted, zero, kinds, quiet);
  result("diag FENCE_CLEAR zeroes the suspicion and drops records over the resource for two boundaries",
         not_fenced == 0 && frozen == 16 && lifted == 1 && zero == 0 && quiet && ppn_model_diag_suspicion(Link45) == 0,
         detail);

  // the rest of the path still leads from before the fence; the link is charged again after the mask
  diag_report(many, 8, 0, 0);
  ppn_model_diag_take(6);
  int kind = diag_close(-1);
  snprintf(detail, sizeof detail, "kind %d, s link 4>5 %d", kind, ppn_model_diag_suspicion(Link45));
  result("diag after two boundaries the cleared resource is charged and ranked again",
         ppn_model_diag_suspicion(Link45) == 8 && ppn_model_diag_charged(Link45) == 1 && kind == 2, detail);
}

// A sync-kind message from a tile other than the time master is a misroute and sets no time, even for a resync.
// The same stamp in the master's own sync is taken, which shows that the stamp would move the tile's time.
static void foreign_run(int sender, int instant, int dst, int startup, int resync_tick, int shift) {
  const int cycle = 2;
  int64_t g = (int64_t)cycle * ppn_model_cycle_len() + instant;
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ppn_model_sim_foreign(sender, cycle, instant, (long long)(g + shift), (long long)cycle << 20 | instant, startup);
  if (resync_tick >= 0) ppn_model_sim_action(3, dst, cycle, resync_tick);
  ppn_model_sim_run(cycle + 4);
}

static void run_foreign_sync(void) {
  if (ppn_model_load(case_path("modes.txt"))) return;
  int count = ppn_model_msg_count(0);
  int pick = -1, master_sync = -1;
  for (int k = 0; k < count && pick < 0; k++) {
    int src = ppn_model_msg(0, k, 0), dst = ppn_model_msg(0, k, 1);
    if (src == 0 || dst == 0 || ppn_model_msg(0, k, 7) != 0 || ppn_model_msg(0, k, 3) < 2) continue;
    for (int m = 0; m < count; m++)
      if (ppn_model_msg(0, m, 7) == 1 && ppn_model_msg(0, m, 1) == dst) master_sync = m;
    int gap = ppn_model_msg(0, k, 5) - ppn_model_msg(0, master_sync, 5);
    if (gap >= 8 || (gap <= -8 && ppn_model_msg(0, k, 5) >= 8)) pick = k;
  }
  char detail[256];
  if (pick < 0) {
    result("foreign sync: modes.txt holds a data message to a tile away from its sync", 0, "none found");
    return;
  }
  int sender = ppn_model_msg(0, pick, 0), dst = ppn_model_msg(0, pick, 1);
  int foreign_at = ppn_model_msg(0, pick, 5), master_at = ppn_model_msg(0, master_sync, 5);
  // the resync reaches the tile between the two syncs, ahead of the foreign one
  int resync = foreign_at > master_at ? master_at + 1 : foreign_at - 4;
  const int shift = 1000;

  foreign_run(sender, ppn_model_msg(0, pick, 4), dst, 0, resync, shift);
  int failures = 0, misroutes = 0, silent = 0, named = 0;
  for (int c = 0; c < 6; c++) {
    if (ppn_model_sim_eval(c, 0) != 0) named++;
    for (int t = 0; t < 16; t++) {
      if (ppn_model_sim_tile(c, t, 3)) silent++;
      for (int r = 1; r < 5; r++) failures += ppn_model_sim_results(c, t, r);
    }
  }
  misroutes = ppn_model_sim_results(2, dst, 4);
  int record_ok = 0;
  for (int i = 0; i < ppn_model_sim_record_count(2, dst); i++)
    if (ppn_model_sim_record(2, dst, i) == (sender << 2 | 3)) record_ok = 1;
  int ok = failures == 2 && misroutes == 1 && ppn_model_sim_results(2, dst, 1) == 1 && record_ok && !silent &&
           !named && ppn_model_sim_time(dst, 0) == 0 && ppn_model_sim_time(dst, 1) == 1 && ppn_model_sim_time(dst, 2) == 0;
  snprintf(detail, sizeof detail,
           "%d->%d: %d failures, %d misroutes, record %d, %d fail-silent, %d evaluations, offset %d, %d taken from %d",
           sender, dst, failures, misroutes, record_ok, silent, named, ppn_model_sim_time(dst, 0),
           ppn_model_sim_time(dst, 1), ppn_model_sim_time(dst, 2));
  result("foreign sync on a resync: a misroute and an omission at the destination, time from the master's sync", ok,
         detail);

  foreign_run(sender, ppn_model_msg(0, pick, 4), dst, 1, -1, shift);
  ok = ppn_model_sim_results(2, dst, 4) == 1 && ppn_model_sim_results(2, dst, 1) == 1 && ppn_model_sim_time(dst, 0) == 0 &&
       ppn_model_sim_time(dst, 1) == 0 && !ppn_model_sim_tile(3, dst, 3);
  snprintf(detail, sizeof detail, "%d misroutes, %d omissions, offset %d", ppn_model_sim_results(2, dst, 4),
           ppn_model_sim_results(2, dst, 1), ppn_model_sim_time(dst, 0));
  result("foreign start-up sync: a misroute, no time set", ok, detail);

  foreign_run(0, ppn_model_msg(0, master_sync, 4), dst, 0, master_at - 4, shift);
  ok = ppn_model_sim_time(dst, 0) == shift && ppn_model_sim_time(dst, 1) == 1 && ppn_model_sim_time(dst, 2) == 0;
  snprintf(detail, sizeof detail, "offset %d, %d taken", ppn_model_sim_time(dst, 0), ppn_model_sim_time(dst, 1));
  result("the same stamp in the master's sync moves the resynced tile's time", ok, detail);
}

// slack held from cycle 1 walks the eight-mode image up to mode 7, where it stays until slack clears
static void run_eight_sequence(void) {
  if (ppn_model_load(case_path("eight.txt"))) return;
  const int expected[14] = {0, 0, 1, 2, 3, 4, 5, 6, 7, 7, 7, 0, 0, 0};
  ppn_model_stim_clear();
  ppn_model_stim_event(3, 1, 1, 0);
  ppn_model_stim_event(3, 0, 10, 0);
  int ok = ppn_model_mode_run(14) == 0;
  char detail[128] = "modes";
  for (int c = 0; c < 14; c++) {
    if (ppn_model_mode_of(c) != expected[c]) ok = 0;
    snprintf(detail + strlen(detail), sizeof detail - strlen(detail), " %d", ppn_model_mode_of(c));
  }
  result("eight.txt: slack walks modes 0 to 7 and its clearing returns to mode 0", ok, detail);
}

// replicated messages: marking, pairing, pair publication and the fallback latency
static int find_msg(int mode, int src, int port, int instant) {
  for (int k = 0; k < ppn_model_msg_count(mode); k++)
    if (ppn_model_msg(mode, k, 0) == src && ppn_model_msg(mode, k, 2) == port && ppn_model_msg(mode, k, 4) == instant)
      return k;
  return -1;
}

// latency by the formula of the specification, with the hops counted from the text
static int replica_delivery(int instant, int hops, int words) { return instant + 9 + 2 * hops + words; }

static int publication_is(int cycle, int tile, int port, int count, int tick, int copy, char *detail, size_t size) {
  int seen[7];
  for (int f = 0; f < 7; f++) seen[f] = ppn_model_sim_publish(cycle, tile, port, f);
  snprintf(detail, size, "cycle %d tile %d buffer %d: count %d, first tick %d copy %d paired %d, second %d %d %d",
           cycle, tile, port, seen[0], seen[1], seen[2], seen[3], seen[4], seen[5], seen[6]);
  return seen[0] == count && (count == 0 || (seen[1] == tick && seen[2] == copy && seen[3] == 1));
}

static void run_replica(void) {
  char detail[256];
  if (ppn_model_load(case_path("replica_latency.txt"))) {
    result("replica_latency loads", 0, ppn_model_error());
    return;
  }
  int long_a = find_msg(0, 0, 7, 2), long_b = find_msg(0, 0, 7, 13);
  int first_a = find_msg(0, 3, 6, 60), first_b = find_msg(0, 3, 6, 64);
  int second_a = find_msg(0, 3, 6, 100), second_b = find_msg(0, 3, 6, 104);
  int short_a = find_msg(0, 12, 5, 2), short_b = find_msg(0, 12, 5, 5);
  int pairs[4][2] = {{long_a, long_b}, {first_a, first_b}, {second_a, second_b}, {short_a, short_b}};
  int ok = 1;
  for (int p = 0; p < 4; p++)
    for (int c = 0; c < 2; c++) {
      int k = pairs[p][c];
      if (k < 0 || ppn_model_msg(0, k, 9) != 1 || ppn_model_msg(0, k, 10) != c ||
          ppn_model_msg(0, k, 11) != pairs[p][!c] ||
          (int)((uint64_t)ppn_model_head(0, k, 5) >> 62 & 1) != c)
        ok = 0;
    }
  result("replica_latency: copies paired in TX order, partner indices and the head's copy bit", ok, "fields");
  result("replica_latency: copy A is the fault-free first delivery except where copy B has the shorter route",
         ppn_model_msg(0, long_a, 12) == 1 && ppn_model_msg(0, long_b, 12) == 0 &&
             ppn_model_msg(0, first_a, 12) == 1 && ppn_model_msg(0, short_a, 12) == 0 &&
             ppn_model_msg(0, short_b, 12) == 1,
         "first");
  uint32_t head0 = (uint32_t)ppn_model_entry_word(0, 0, 1);
  uint32_t head15 = (uint32_t)ppn_model_entry_word(15, 0, 1);
  uint32_t head8 = (uint32_t)ppn_model_entry_word(8, 0, 1);
  snprintf(detail, sizeof detail, "header words 0x%08x 0x%08x 0x%08x", head0, head15, head8);
  result("replica_latency: tx_pairs and rx_pairs in header bits 47:32 and 63:48",
         head0 == 1u << 7 && head15 == 1u << (16 + 7) && head8 == 1u << (16 + 6) &&
             ppn_model_pairs(0, 3, 0) == 1 << 6 && ppn_model_pairs(0, 13, 1) == 1 << 5 &&
             ppn_model_pairs(0, 1, 0) == 0 && ppn_model_pairs(1, 0, 0) == 0 && ppn_model_pairs(0, 16, 0) == -1,
         detail);

  // fault-free: the first copy of every pair is published, each pair of tile 3 once
  int l_long_a = replica_delivery(2, 6, 8), l_long_b = replica_delivery(13, 6, 8);
  int l_first = replica_delivery(60, 5, 1), l_second = replica_delivery(100, 5, 1);
  int l_short_b = replica_delivery(5, 1, 1);
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ok = ppn_model_sim_run(3) == 0;
  for (int c = 0; c < 3 && ok; c++) {
    ok = publication_is(c, 15, 7, 1, l_long_a, 0, detail, sizeof detail) &&
         publication_is(c, 13, 5, 1, l_short_b, 1, detail, sizeof detail) &&
         publication_is(c, 8, 6, 2, l_first, 0, detail, sizeof detail) &&
         ppn_model_sim_publish(c, 8, 6, 4) == l_second && ppn_model_sim_publish(c, 8, 6, 5) == 0 &&
         ppn_model_sim_publish(c, 8, 6, 6) == 1 && ppn_model_sim_results(c, 15, 0) == 2 &&
         ppn_model_sim_results(c, 8, 0) == 4 && ppn_model_sim_record_count(c, 15) == 0;
  }
  result("replica_latency fault-free: first copy published on its tick, both copies classified good, two pairs of "
         "one buffer both published",
         ok && ppn_model_sim_single_copy(15) == 0 && ppn_model_sim_single_copy(8) == 0, detail);

  // copy A dropped on link 0>1: copy B at its own tick, 40 ticks after copy A's instant against 29
  ppn_model_sim_fault(1, 32, 0, 0, 1);
  ok = ppn_model_sim_run(3) == 0;
  for (int c = 0; c < 3 && ok; c++)
    ok = publication_is(c, 15, 7, 1, l_long_b, 1, detail, sizeof detail) &&
         ppn_model_sim_record_count(c, 15) == 1 &&
         (uint32_t)ppn_model_sim_record(c, 15, 0) == record_of(msg_route(0, long_a), 0, 1) &&
         ppn_model_sim_results(c, 15, 0) == 1;
  result("replica_latency copy A dropped: copy B published on its tick, copy A omitted on its own route", ok, detail);
  snprintf(detail, sizeof detail, "latencies %d and %d, SINGLE_COPY %d", l_long_a - 2, l_long_b - 2,
           ppn_model_sim_single_copy(15));
  result("replica_latency: seven routers and ten flits with one idle tick, 40 ticks from copy A's instant against "
         "29, one SINGLE_COPY per cycle",
         l_long_a - 2 == 29 && l_long_b - 2 == 40 && ppn_model_sim_single_copy(15) == 3, detail);

  // copy B dropped on link 0>4: copy A is published as without a fault
  ppn_model_sim_fault(1, 56 + 1 * 0, 0, 0, 1);
  ok = ppn_model_sim_run(2) == 0 && publication_is(1, 15, 7, 1, l_long_a, 0, detail, sizeof detail) &&
       (uint32_t)ppn_model_sim_record(1, 15, 0) == record_of(msg_route(0, long_b), 0, 1);
  result("replica_latency copy B dropped on link 0>4: copy A published, copy B omitted on its own route", ok, detail);

  // rule 13 runs its own faults on load and leaves the caller's fault in place
  ppn_model_sim_clear();
  ppn_model_sim_fault(1, 0, 0, 0, 1);
  if (ppn_model_load(case_path("replica_gap.txt"))) {
    result("replica_gap loads", 0, ppn_model_error());
    return;
  }
  ok = ppn_model_sim_run(1) == 0 && ppn_model_sim_publish(0, 5, 0, 0) == 0 && ppn_model_sim_record_count(0, 5) == 2;
  result("replica_gap: a fault set before the load still applies after rule 13", ok, "fault setup");
  int gap_a = replica_delivery(2, 2, 1), gap_b = replica_delivery(6, 2, 1);

  // a delayed copy is never published, and the copy one tick behind it is not disturbed
  ppn_model_sim_clear();
  ppn_model_sim_fault(3, 17, 0, 0, 1);
  ok = ppn_model_sim_run(2) == 0 && publication_is(1, 5, 0, 1, gap_b, 1, detail, sizeof detail) &&
       ppn_model_sim_results(1, 5, 0) == 1 && ppn_model_sim_results(1, 5, 3) == 1 &&
       (uint32_t)ppn_model_sim_record(1, 5, 0) == record_of(msg_route(0, 0), 0, 3) &&
       ppn_model_sim_counter(0) == 0;
  result("replica_gap delay at router 1: copy A delayed and not published, copy B published on its tick", ok,
         detail);

  // a fault at the source tile takes both copies, which source rule 13 leaves out
  ppn_model_sim_fault(1, 0, 0, 0, 1);
  ok = ppn_model_sim_run(2) == 0 && publication_is(1, 5, 0, 0, 0, 0, detail, sizeof detail) &&
       ppn_model_sim_record_count(1, 5) == 2 && ppn_model_sim_single_copy(5) == 0;
  result("replica_gap drop at tile 0: nothing published, two failure records, no SINGLE_COPY", ok, detail);

  // fault-free, the copy that arrives second is dropped
  ppn_model_sim_clear();
  ok = ppn_model_sim_run(1) == 0 && publication_is(0, 5, 0, 1, gap_a, 0, detail, sizeof detail) &&
       ppn_model_sim_results(0, 5, 0) == 2;
  result("replica_gap fault-free: copy A published, copy B classified good and dropped", ok, detail);

  // the corner tile's detour mode sends its message unpaired
  ok = ppn_model_load(case_path("replica_corner.txt")) == 0;
  snprintf(detail, sizeof detail, "%s", ppn_model_error());
  ok = ok && ppn_model_pairs(0, 0, 0) == 1 << 4 && ppn_model_pairs(0, 5, 1) == 1 << 4 &&
       ppn_model_pairs(1, 0, 0) == 0 && ppn_model_pairs(1, 5, 1) == 0 && ppn_model_msg_count(1) == 1 &&
       ppn_model_msg(1, 0, 9) == 0 && ppn_model_msg(1, 0, 11) == -1 && ppn_model_msg(1, 0, 12) == 1 &&
       ((uint64_t)ppn_model_head(1, 0, 0) >> 62 & 1) == 0;
  result("replica_corner: paired in mode 0, unpaired and unmarked in the detour mode, accepted", ok, detail);

  // the generated image keeps its promises
  clock_t start = clock();
  if (ppn_model_load(case_path("replica.txt"))) {
    result("replica loads", 0, ppn_model_error());
    return;
  }
  printf("replica.txt loads in %.2f s with rule 13\n", (double)(clock() - start) / CLOCKS_PER_SEC);
  int senders = 0;
  for (int t = 0; t < 16; t++) senders += (ppn_model_pairs(0, t, 0) >> 6 & 1) && (ppn_model_pairs(0, t, 1) >> 6 & 1);
  long_a = long_b = -1;
  for (int k = 0; k < ppn_model_msg_count(0); k++)
    if (ppn_model_msg(0, k, 0) == 0 && ppn_model_msg(0, k, 2) == 7) {
      if (ppn_model_msg(0, k, 10)) long_b = k;
      else long_a = k;
    }
  ok = senders == 16 && long_a >= 0 && long_b >= 0 && ppn_model_msg(0, long_a, 8) == 7 &&
       ppn_model_msg(0, long_b, 8) == 7 && ppn_model_msg(0, long_a, 3) == 8 &&
       ppn_model_msg(0, long_b, 4) - ppn_model_msg(0, long_a, 4) == 11 &&
       ppn_model_msg(0, long_b, 5) - ppn_model_msg(0, long_a, 4) == 40;
  snprintf(detail, sizeof detail, "%d tiles marked, long pair %d %d", senders, long_a, long_b);
  result("replica.txt: every tile sends a pair, and the seven-router ten-flit pair is one idle tick apart", ok,
         detail);
  ppn_model_stim_clear();
  ppn_model_sim_clear();
  ok = ppn_model_sim_run(3) == 0;
  int published = 0, failures = 0;
  for (int t = 0; t < 16; t++) {
    published += ppn_model_sim_publish(2, t, 6, 0);
    failures += ppn_model_sim_record_count(2, t) + ppn_model_sim_single_copy(t);
  }
  snprintf(detail, sizeof detail, "%d publications into buffer 6, %d failures", published, failures);
  result("replica.txt fault-free: seventeen pairs of buffer 6 published once each, no failure", ok &&
         published == 17 && failures == 0 && ppn_model_sim_publish(2, 15, 7, 2) == 0, detail);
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
  run_sweep_image();
  run_sweep_clean();
  run_fault_small();
  run_sweep_faults();
  run_sweep_targets();
  run_mode_sequence();
  run_modes_image();
  run_modes_sequence();
  run_modes_detours();
  run_foreign_sync();
  run_eight_sequence();
  run_replica();
  run_diag();
  run_diag_stopped();
  run_diag_held();
  run_diag_clear();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
