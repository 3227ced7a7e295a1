// fused_cover_seq with the micro-op cache off, so that the decoder meets
// every pair and the taken end behind it
// #tb: uoc_enable 0
// #tb: probe_on_store 1
// #tb: covered_min 16
#define KIND 5
#include "harness.h"
#include "fused_cover.h"
