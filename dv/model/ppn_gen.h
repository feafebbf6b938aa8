#ifndef PPN_GEN_H
#define PPN_GEN_H

#include <stdio.h>

// writes the generated schedule text named by the command words; 0 on success
int ppn_gen_text(int argc, const char *const *argv, FILE *out);

// loads schedule text from an open file, as ppn_model_load does from a path
int model_load_stream(FILE *file);

// source rule 13 on load, on by default
void model_fault_rule(int on);

#endif
