// The decoder-path overrides on stale ends with the micro-op cache off
// #tb: uoc_enable 0
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 18
#include "stale_override.S"
