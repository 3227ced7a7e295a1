// The early-wake program over all 32 functions, about twelve lines to a
// micro-op cache set, with rename often stalled: fills evict heads that the
// probe has just found present, before the fetch lookup reaches them
// #tb: backpressure 60
#define FUNCTION_MASK 31
#include "footprint_wake.S"
