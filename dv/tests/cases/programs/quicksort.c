/* Recursive quicksort of a generated array */
#include "workload.h"

#define COUNT 1400

static int32_t values[COUNT];

static void quicksort(int32_t *data, int low, int high)
{
    while (low < high) {
        int32_t pivot = data[(low + high) / 2];
        int left = low;
        int right = high;

        while (left <= right) {
            while (data[left] < pivot)
                left++;
            while (data[right] > pivot)
                right--;
            if (left <= right) {
                int32_t swap = data[left];
                data[left] = data[right];
                data[right] = swap;
                left++;
                right--;
            }
        }

        /* Recurse into the smaller side to bound the stack */
        if (right - low < high - left) {
            quicksort(data, low, right);
            low = left;
        } else {
            quicksort(data, left, high);
            high = right;
        }
    }
}

int main(void)
{
    uint32_t seed = 0x5eed1234u;
    int64_t sum_before = 0;
    int64_t sum_after = 0;

    for (int i = 0; i < COUNT; i++) {
        values[i] = (int32_t)(next_random(&seed) % 100000u) - 50000;
        sum_before += values[i];
    }

    quicksort(values, 0, COUNT - 1);

    for (int i = 0; i < COUNT; i++) {
        sum_after += values[i];
        if (i > 0 && values[i - 1] > values[i])
            return 1;
    }
    return sum_before != sum_after;
}
