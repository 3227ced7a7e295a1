// The overrides behind the jalr with the micro-op cache off
// #tb: uoc_enable 0
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 26
// #tb: max_cycles 1000000
#include "stale_split_taken_jalr.S"
