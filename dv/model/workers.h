#ifndef WORKERS_H
#define WORKERS_H

#include <stddef.h>
#include <time.h>

/* Zeroed memory that forked workers share with the parent */
void *shared_zeroed(size_t bytes);

/* Runs body(id, arg) in count forked workers and exits with 2 if any fails */
void fork_workers(int count, void (*body)(int, void *), void *arg);

/* Seconds of the monotonic clock since start */
double seconds_since(const struct timespec *start);

#endif
