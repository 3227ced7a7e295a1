// The call program with a reset in mid-traffic
// #tb: reset_at 1500
#include "calls.S"
