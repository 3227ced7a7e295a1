// The overrides on stale ends behind a c.add with the micro-op cache off
// #tb: uoc_enable 0
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 12
#include "stale_override_rvc.S"
