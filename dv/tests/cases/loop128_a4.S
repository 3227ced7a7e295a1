// Resident 128-byte loop with its head 4 bytes past a window boundary
// #tb: measure_loop @loop_head @loop_end
// #tb: min_rate 7.5
#define HEAD_OFFSET 4
#include "harness.h"
#include "loop128.h"
