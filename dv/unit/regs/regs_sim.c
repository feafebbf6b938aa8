/* the fault simulation that the model's image checks call */
#include "../../model/ppn_sim.c"
