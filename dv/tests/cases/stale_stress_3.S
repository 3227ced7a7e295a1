// Stale predictor ends over shifted code, micro-op cache toggled under traffic
// #tb: probe_on_store 1
// #tb: uoc_toggle 30 250 40 8
// #tb: count_from @stale_first
// #tb: count_min SQ_PREDECODE 48
// #tb: max_cycles 1500000
#define STRESS_SEED 0x5eed0003
#include "harness.h"
#include "stale_stress.h"
