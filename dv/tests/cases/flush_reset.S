// The flush program reset in mid-traffic, with the REPLAY redirect and its
// fence.i flush in the first cycle after the reset on every seed
// #tb: reset_at 20000
// #tb: reset_redirect 1
// #tb: reset_source dec
#include "flush_burst.S"
