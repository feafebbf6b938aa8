#ifndef PPN_GEN_H
#define PPN_GEN_H

#include <stdio.h>

// writes the generated schedule text named by the command words; 0 on success
int ppn_gen_text(int argc, const char *const *argv, FILE *out);

#endif
