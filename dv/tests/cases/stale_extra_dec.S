// The extra-window stale ends with the micro-op cache off, so that every
// pass after the rewrite runs on the decoder path
// #tb: uoc_enable 0
// #tb: probe_on_store 1
// #tb: count_from @patched
// #tb: count_min SQ_PREDECODE 18
#include "stale_extra.S"
