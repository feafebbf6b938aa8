/* the stimulus lists of the fault simulation */
#include "../../model/ppn_mode.c"
