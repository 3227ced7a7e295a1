// The wake-cycle redirect program with rename often stalled, so that the
// redirect also meets a woken decoder whose D4 holds its output
// #tb: backpressure 40
// #tb: wake_redirects 1
#include "wake_redirect.S"
