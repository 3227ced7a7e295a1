// The override behind a ret with the micro-op cache off
// #tb: uoc_enable 0
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 6
#include "stale_override_jalr.S"
