/* Age guard search */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#define MAX_THREADS 4
#define AGE_BITS 9
#define AGE_MASK ((1u << AGE_BITS) - 1u)

enum { NOT_ELIGIBLE, ELIGIBLE_OVER, ELIGIBLE_UNDER };

typedef struct {
  unsigned age[MAX_THREADS];
  unsigned counted[MAX_THREADS];
  unsigned pointer;
} state_t;

static int threads;
static unsigned limit;
static int static_only;

/* Pack a state into 64 bits: ages, counted runs (2 bits), pointer */
static uint64_t pack(const state_t *s) {
  uint64_t key = s->pointer;
  for (int t = 0; t < threads; t++) {
    key = (key << AGE_BITS) | s->age[t];
    key = (key << 2) | s->counted[t];
  }
  return key;
}

static void unpack(uint64_t key, state_t *s) {
  memset(s, 0, sizeof *s);
  for (int t = threads - 1; t >= 0; t--) {
    s->counted[t] = key & 3u;
    key >>= 2;
    s->age[t] = key & AGE_MASK;
    key >>= AGE_BITS;
  }
  s->pointer = (unsigned)key;
}

/* Open-addressing hash set with a work queue in insertion order */
static uint64_t *table;
static uint64_t table_size;
static uint64_t *queue;
static uint64_t queue_tail;
static uint64_t queue_capacity;

static void set_init(uint64_t size) {
  table_size = size;
  table = calloc(table_size, sizeof *table);
  queue_capacity = size / 2;
  queue = malloc(queue_capacity * sizeof *queue);
  queue_tail = 0;
  if (!table || !queue) {
    fprintf(stderr, "age search: out of memory\n");
    exit(2);
  }
}

static void set_free(void) {
  free(table);
  free(queue);
}

/* Insert a state, keys are stored plus one so that zero marks a free slot */
static void visit(uint64_t key) {
  uint64_t stored = key + 1;
  uint64_t slot = (stored * 0x9E3779B97F4A7C15ull) & (table_size - 1);
  while (table[slot] != 0) {
    if (table[slot] == stored) return;
    slot = (slot + 1) & (table_size - 1);
  }
  if (queue_tail == queue_capacity) {
    fprintf(stderr, "age search: state table full\n");
    exit(2);
  }
  table[slot] = stored;
  queue[queue_tail++] = key;
}

static unsigned distance(unsigned thread, unsigned pointer) {
  return (thread + threads - pointer) % threads;
}

/* Bounds of the interface chapter, as violated counts */
static unsigned fail_pass;
static unsigned fail_static;
static unsigned fail_counted;
static unsigned long long worst_age;
static unsigned long long worst_counted;
static unsigned long long static_changed;

static void report(const char *what, const state_t *s, const int *input, int mode_static,
                   unsigned winner) {
  static int shown;
  if (shown++ >= 4) return;
  printf("age search: N=%d A=%u %s: ages", threads, limit, what);
  for (int t = 0; t < threads; t++) printf(" %u", s->age[t]);
  printf(", pointer %u, %s, inputs", s->pointer, mode_static ? "static" : "dynamic");
  for (int t = 0; t < threads; t++) printf(" %d", input[t]);
  printf(", winner %u\n", winner);
}

/* Apply one choice and queue the next state */
static void step(const state_t *s, const int *input, int mode_static, unsigned winner,
                 int winner_aged) {
  state_t next = *s;
  next.pointer = (winner + 1) % threads;
  for (int t = 0; t < threads; t++) {
    int passed = input[t] == ELIGIBLE_UNDER && (unsigned)t != winner;
    if (passed) {
      next.age[t] = s->age[t] + 1;
      next.counted[t] = winner_aged ? s->counted[t] + 1 : 0;
    } else {
      next.age[t] = 0;
      next.counted[t] = 0;
    }
    if (next.age[t] > worst_age) worst_age = next.age[t];
    if (next.counted[t] > worst_counted) worst_counted = next.counted[t];

    /* Passed over more than A + N - 1 times in a row */
    if (next.age[t] > limit + threads - 1) {
      fail_pass++;
      report("pass bound", s, input, mode_static, winner);
      next.age[t] = limit + threads - 1;
    }

    /* Static mode: more than N - 1 other threads ahead */
    if (static_only && next.age[t] > (unsigned)threads - 1) {
      fail_static++;
      report("static bound", s, input, mode_static, winner);
    }

    /* More than N - 1 counted cycles in a row */
    if (next.counted[t] > (unsigned)threads - 1) {
      fail_counted++;
      report("counted bound", s, input, mode_static, winner);
      next.counted[t] = threads - 1;
    }
  }
  visit(pack(&next));
}

/* Every choice the rule allows from one state */
static void expand(const state_t *s) {
  int input[MAX_THREADS];
  int combinations = 1;
  for (int t = 0; t < threads; t++) combinations *= 3;

  for (int code = 0; code < combinations; code++) {
    int rest = code;
    int any = 0;
    int any_aged = 0;
    for (int t = 0; t < threads; t++) {
      input[t] = rest % 3;
      rest /= 3;
      if (input[t] != NOT_ELIGIBLE) {
        any = 1;
        if (limit != 0 && s->age[t] >= limit) any_aged = 1;
      }
    }

    /* No choice, every age restarts */
    if (!any) {
      state_t next = *s;
      for (int t = 0; t < threads; t++) {
        next.age[t] = 0;
        next.counted[t] = 0;
      }
      visit(pack(&next));
      continue;
    }

    for (int mode_static = static_only; mode_static <= 1; mode_static++) {
      if (any_aged) {
        /* Largest age, ties to the first at or after the pointer */
        int best = -1;
        for (int t = 0; t < threads; t++) {
          if (input[t] == NOT_ELIGIBLE || s->age[t] < limit) continue;
          if (best < 0 || s->age[t] > s->age[best] ||
              (s->age[t] == s->age[best] &&
               distance(t, s->pointer) < distance(best, s->pointer))) {
            best = t;
          }
        }

        /* Count static choices in which the guard overrides the pointer */
        if (mode_static) {
          for (unsigned d = 0; d < (unsigned)threads; d++) {
            unsigned t = (s->pointer + d) % threads;
            if (input[t] != NOT_ELIGIBLE) {
              if (t != (unsigned)best) static_changed++;
              break;
            }
          }
        }
        step(s, input, mode_static, (unsigned)best, 1);
      } else if (mode_static) {
        /* First eligible at or after the pointer */
        for (unsigned d = 0; d < (unsigned)threads; d++) {
          unsigned t = (s->pointer + d) % threads;
          if (input[t] != NOT_ELIGIBLE) {
            step(s, input, mode_static, t, 0);
            break;
          }
        }
      } else {
        /* Micro-ops in flight are free, so any eligible thread can win */
        for (int t = 0; t < threads; t++) {
          if (input[t] != NOT_ELIGIBLE) step(s, input, mode_static, (unsigned)t, 0);
        }
      }
    }
  }
}

int main(int argc, char **argv) {
  if (argc != 5) {
    fprintf(stderr, "usage: age_guard_search THREADS FIRST_LIMIT LAST_LIMIT static|any\n");
    return 2;
  }
  threads = atoi(argv[1]);
  unsigned first = (unsigned)atoi(argv[2]);
  unsigned last = (unsigned)atoi(argv[3]);
  static_only = strcmp(argv[4], "static") == 0;
  if (threads < 2 || threads > MAX_THREADS || first < 1 || last > 255 || first > last) {
    fprintf(stderr, "age search: bad arguments\n");
    return 2;
  }

  int failed = 0;
  for (limit = first; limit <= last; limit++) {
    clock_t start = clock();
    uint64_t size = 1u << 16;
    uint64_t room = (uint64_t)(limit + threads + 1);
    uint64_t estimate = 64;
    for (int t = 1; t < threads; t++) estimate *= room;
    while (size < 4 * estimate && size < (1ull << 31)) size <<= 1;
    set_init(size);

    fail_pass = fail_static = fail_counted = 0;
    worst_age = worst_counted = static_changed = 0;

    /* Reset: every age zero, pointer at thread 0 */
    state_t reset;
    memset(&reset, 0, sizeof reset);
    visit(pack(&reset));
    for (uint64_t head = 0; head < queue_tail; head++) {
      state_t s;
      unpack(queue[head], &s);
      expand(&s);
    }

    int ok = fail_pass == 0 && fail_static == 0 && fail_counted == 0;
    printf("age search: N=%d A=%u %s: %llu states, largest age %llu (bound %u), "
           "longest counted run %llu (bound %d)%s, %s in %.1f s\n",
           threads, limit, static_only ? "static mode" : "either mode",
           (unsigned long long)queue_tail, worst_age,
           static_only ? (unsigned)threads - 1 : limit + threads - 1, worst_counted,
           threads - 1, !static_only ? "" :
           static_changed ? ", guard changes a static choice" : ", guard never changes a static choice",
           ok ? "holds" : "FAILS",
           (double)(clock() - start) / CLOCKS_PER_SEC);
    fflush(stdout);
    failed |= !ok;
    set_free();
  }
  return failed;
}
