// The tail-only stale end with the micro-op cache off
// #tb: uoc_enable 0
// #tb: probe_on_store 1
// #tb: count_from @patched
// #tb: count_min SQ_PREDECODE 4
#include "stale_tail.S"
