// The early-wake program reset while the micro-op cache streams. Every reset
// leaves that cache empty, so the first queue write after it comes from the
// decoder. No fence.i follows the reset, so nothing else empties it.
// #tb: reset_at 6000
// #tb: reset_redirect 0
// #tb: reset_source dec
#include "footprint_wake.S"
