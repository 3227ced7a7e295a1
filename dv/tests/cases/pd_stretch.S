// Predecode corrections in front of code that the micro-op cache holds
// #tb: probe_on_store 1
// #tb: count_from @first_stale
// #tb: count_min SQ_PREDECODE 36
#include "harness.h"
#include "pd_stretch.h"
