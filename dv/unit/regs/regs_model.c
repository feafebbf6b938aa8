/* the reference model's route rules, built into this testbench */
#include "../../model/ppn_model.c"
