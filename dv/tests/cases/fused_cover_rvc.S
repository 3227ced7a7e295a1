// A c.lui and addi pair whose addi wholly covers two blocks
// #tb: probe_on_store 1
// #tb: covered_min 16
#define KIND 4
#include "harness.h"
#include "fused_cover.h"
