// The resident loop with the micro-op cache disabled, so the decoder alone delivers
// #tb: uoc_enable 0
// #tb: measure_loop @loop_head @loop_end
// #tb: min_rate 5.5
#define HEAD_OFFSET 4
#include "harness.h"
#include "loop128.h"
