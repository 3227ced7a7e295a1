// The call program with a reset in mid-traffic, after which the micro-op
// cache must be empty
// #tb: reset_at 1500
// #tb: reset_source dec
#include "calls.S"
