/* Heap sort of generated values */
#include "workload.h"

#define COUNT 900

static int32_t values[COUNT];

static void sift_down(int32_t *heap, int at, int size)
{
    int32_t value = heap[at];
    for (;;) {
        int child = 2 * at + 1;
        if (child >= size)
            break;
        if (child + 1 < size && heap[child + 1] > heap[child])
            child++;
        if (heap[child] <= value)
            break;
        heap[at] = heap[child];
        at = child;
    }
    heap[at] = value;
}

int main(void)
{
    uint32_t seed = 0x4ea95047u;
    int64_t sum_before = 0;
    int64_t sum_after = 0;

    for (int i = 0; i < COUNT; i++) {
        values[i] = (int32_t)(next_random(&seed) & 0xffff) - 0x8000;
        sum_before += values[i];
    }

    for (int i = COUNT / 2 - 1; i >= 0; i--)
        sift_down(values, i, COUNT);

    for (int end = COUNT - 1; end > 0; end--) {
        int32_t largest = values[0];
        values[0] = values[end];
        values[end] = largest;
        sift_down(values, 0, end);
    }

    for (int i = 0; i < COUNT; i++) {
        sum_after += values[i];
        if (i > 0 && values[i - 1] > values[i])
            return 1;
    }
    return sum_before != sum_after;
}
