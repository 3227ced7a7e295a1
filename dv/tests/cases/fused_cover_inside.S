// A lui and addi pair that wholly covers three blocks, the first inside the lui
// #tb: probe_on_store 1
// #tb: covered_min 16
#define KIND 2
#include "harness.h"
#include "fused_cover.h"
