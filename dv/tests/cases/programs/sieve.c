/* Sieve of Eratosthenes */
#include "workload.h"

#define LIMIT 20000

static uint8_t composite[LIMIT];

int main(void)
{
    int primes = 0;

    for (int i = 2; i * i < LIMIT; i++)
        if (!composite[i])
            for (int multiple = i * i; multiple < LIMIT; multiple += i)
                composite[multiple] = 1;

    for (int i = 2; i < LIMIT; i++)
        primes += !composite[i];

    /* pi(20000) */
    return primes != 2262;
}
