// The redirect burst with rename stalled most of the time, so that
// redirects arrive while the micro-op queue is full and rename stalls
// #tb: backpressure 80
// #tb: count_min SQ_TARGET 60
// #tb: count_min SQ_DIR 100
// #tb: count_from @burst_loop 9
#include "redirect_burst.S"
