// Stale predictor ends over shifted code, micro-op cache off
// #tb: probe_on_store 1
// #tb: uoc_enable 0
// #tb: count_from @stale_first
// #tb: count_min SQ_PREDECODE 48
// #tb: max_cycles 1500000
#define STRESS_SEED 0x5eed000e
#include "harness.h"
#include "stale_stress.h"
