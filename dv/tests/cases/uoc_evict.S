// The early-wake program over all 32 functions with rename often stalled, so
// fills evict heads between the probe and the fetch lookup
// #tb: backpressure 60
#define FUNCTION_MASK 31
#include "footprint_wake.S"
