// Stale predictor ends over shifted code, micro-op cache on, rename stalled
// #tb: probe_on_store 1
// #tb: backpressure 35
// #tb: count_from @stale_first
// #tb: count_min SQ_PREDECODE 48
// #tb: max_cycles 1500000
#define STRESS_SEED 0x5eed0008
#include "harness.h"
#include "stale_stress.h"
