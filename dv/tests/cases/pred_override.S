// The correlated-branch program with rename often stalled, so that the
// overrides of the four history-predicted branches meet younger micro-ops in
// the queue and, now and then, a back-end redirect of the random branch.
// The fast predictor is wrong on about half of those 1,024 branches after the
// warm-up, so at least 64 overrides must come.
// #tb: backpressure 40
// #tb: count_from @corr_loop 65
// #tb: count_min SQ_OVERRIDE 64
// #tb: override_redirects 1
#include "pred_corr.S"
