// The early-wake program reset while the micro-op cache streams, with no
// fence.i after the reset to empty that cache for it
// #tb: reset_at 6000
// #tb: reset_redirect 0
// #tb: reset_source dec
#include "footprint_wake.S"
