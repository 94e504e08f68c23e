/* Driver loop that reads a device FIFO through a pointer held in each driver object */
#include "case_support.h"

/* FIFO data register in the last page of RAM, which the loaded image never covers */
#define FIFO_DATA 0x803ff000ull
#define DRIVERS 4
#define ENTRIES 700

typedef uint64_t (*handler_fn)(uint64_t value);

struct driver {
  volatile uint64_t *fifo;
  handler_fn handle;
  uint64_t count;
};

static uint64_t handle_add(uint64_t value)
{
  return value + 1;
}

static uint64_t handle_xor(uint64_t value)
{
  return value ^ 0x5a5a;
}

static uint64_t handle_shift(uint64_t value)
{
  return value >> 3;
}

static uint64_t handle_mul(uint64_t value)
{
  return value * 3;
}

static const handler_fn handlers[DRIVERS] = {handle_add, handle_xor, handle_shift, handle_mul};
static struct driver drivers[DRIVERS];

/* The load of d->fifo produces the address that the FIFO read consumes */
__attribute__((noipa)) static uint64_t drain(struct driver *d)
{
  uint64_t value = *d->fifo;
  d->count++;
  return d->handle(value);
}

int main(void)
{
  volatile uint64_t *fifo = (volatile uint64_t *)FIFO_DATA;
  uint64_t seed = 0x2468ace;
  uint64_t total = 0;

  for (unsigned index = 0; index < DRIVERS; index++) {
    drivers[index].fifo = fifo;
    drivers[index].handle = handlers[index];
  }

  /* The device receives one entry, and a driver reads it back */
  for (unsigned entry = 0; entry < ENTRIES; entry++) {
    *fifo = lcg_next(&seed);
    total += drain(&drivers[lcg_next(&seed) % DRIVERS]);
  }
  result_sink = total;
  return 0;
}
