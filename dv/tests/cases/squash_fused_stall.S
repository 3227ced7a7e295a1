// The fused-pair squash program with rename often stalled, so that the
// squashes also meet pairs held in D4 and lines held in U3 and U4
// #tb: backpressure 45
// #tb: count_from @busy_loop 17
// #tb: count_min SQ_OVERRIDE 20
// #tb: override_redirects 1
#include "squash_fused.S"
