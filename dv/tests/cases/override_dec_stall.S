// The decoder-path override program with rename often stalled, so that
// overrides also meet a decoder held at D4 and back-end redirects
// #tb: uoc_enable 0
// #tb: backpressure 40
// #tb: count_from @busy_loop 33
// #tb: count_min SQ_OVERRIDE 42
// #tb: override_redirects 1
#include "override_dec.S"
