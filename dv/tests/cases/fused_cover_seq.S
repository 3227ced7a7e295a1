// A fused auipc and jalr to the next instruction whose jalr wholly covers
// two blocks, the last of them predicted taken elsewhere, so that the
// correction of that end must deliver the next instruction
// #tb: probe_on_store 1
// #tb: covered_min 16
#define KIND 5
#include "harness.h"
#include "fused_cover.h"
