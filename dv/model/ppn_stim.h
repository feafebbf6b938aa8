#ifndef PPN_STIM_H
#define PPN_STIM_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

enum {
  StimTiles = 16,
  StimModes = 8,
  StimMgrA = 5,
  StimMgrB = 10,
  StimMaxCycles = 256
};

// EVENTS of a tile as seen on a tick of a cycle
int stim_event_level(int tile, int cycle, int tick);

// the decision copy from attachment side (0 A, 1 B) to a tile is removed in that cycle
int stim_lost(int tile, int cycle, int side);

// a TT message of a source and port is removed at the tile's eject output in that cycle
int stim_dropped(int tile, int cycle, int src, int port);

// per-mode facts of the loaded image used by both simulations
typedef struct {
  int defined;
  int branch;
  int first_decision;
  int cutoff[StimTiles];
  int decision_from[2][StimTiles];
} stim_mode_t;

void stim_modes(stim_mode_t *modes);

// next mode of a tile from the decision copies it kept in a cycle, -1 to stop
int agree_next(int stopped, int own_mode, int copies, const uint64_t *words, int cycle);

// source rule 13 for one mode, at the resources in only (NULL for all): 1 when a fault loses both copies of a
// pair, with copy A's index, the kind and the site
int stim_rule13(int mode, const uint64_t *only, int *pair, int *kind, int *site);

// decision word 0
uint64_t decision_word(int cycle, int mode, int context);

#ifdef __cplusplus
}
#endif

#endif
