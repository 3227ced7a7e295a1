// The not-taken overrides inside instructions with the micro-op cache off
// #tb: uoc_enable 0
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 12
#include "stale_split.S"
