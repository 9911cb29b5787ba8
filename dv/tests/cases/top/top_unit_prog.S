# top_unit_prog: the workload of top_prog.S as the function prog_main, for the top-level programs
# written in C that end with it (top_event.c, top_wq.c).
#define main prog_main
#include "top_prog.S"
