// The correlated-branch program with rename often stalled, so overrides meet
// younger micro-ops in the queue and back-end redirects
// #tb: backpressure 40
// #tb: count_from @corr_loop 65
// #tb: count_min SQ_OVERRIDE 64
// #tb: override_redirects 1
#include "pred_corr.S"
