// A fused auipc and jalr call whose jalr wholly covers two blocks
// #tb: probe_on_store 1
// #tb: covered_min 16
#define KIND 3
#include "harness.h"
#include "fused_cover.h"
