// The override program with the micro-op cache on, so that both loops run
// from cached lines and overrides restart the cache path, short lines and
// full ones
// #tb: count_from @busy_loop 33
// #tb: count_min SQ_OVERRIDE 42
#include "override_dec.S"
