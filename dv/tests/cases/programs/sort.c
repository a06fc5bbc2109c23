// Quicksort, insertion sort and Shell sort on three element widths

#include "programs.h"

static int32_t words[200];
static int16_t halves[100];
static uint64_t doubles[128];
static uint32_t result;

NOINLINE static void quicksort(int32_t *a, long low, long high)
{
    while (low < high) {
        int32_t pivot = a[(low + high) / 2];
        long i = low;
        long j = high;
        while (i <= j) {
            while (a[i] < pivot)
                i++;
            while (a[j] > pivot)
                j--;
            if (i <= j) {
                int32_t t = a[i];
                a[i] = a[j];
                a[j] = t;
                i++;
                j--;
            }
        }
        // Recurse into the smaller side to bound the depth
        if (j - low < high - i) {
            quicksort(a, low, j);
            low = i;
        } else {
            quicksort(a, i, high);
            high = j;
        }
    }
}

NOINLINE static void insertion_sort(int16_t *a, long n)
{
    for (long i = 1; i < n; i++) {
        int16_t v = a[i];
        long j = i - 1;
        while (j >= 0 && a[j] > v) {
            a[j + 1] = a[j];
            j--;
        }
        a[j + 1] = v;
    }
}

NOINLINE static void shell_sort(uint64_t *a, long n)
{
    for (long gap = n / 2; gap > 0; gap /= 2) {
        for (long i = gap; i < n; i++) {
            uint64_t v = a[i];
            long j = i;
            while (j >= gap && a[j - gap] > v) {
                a[j] = a[j - gap];
                j -= gap;
            }
            a[j] = v;
        }
    }
}

int main(void)
{
    uint64_t state = 2026;
    uint32_t errors = 0;

    for (unsigned i = 0; i < 200; i++)
        words[i] = (int32_t)(next_random(&state) - 0x40000000u);
    for (unsigned i = 0; i < 100; i++)
        halves[i] = (int16_t)next_random(&state);
    for (unsigned i = 0; i < 128; i++)
        doubles[i] = next_random(&state) * 0x9E3779B97F4A7C15ULL;

    quicksort(words, 0, 199);
    insertion_sort(halves, 100);
    shell_sort(doubles, 128);

    for (unsigned i = 1; i < 200; i++)
        errors += words[i - 1] > words[i];
    for (unsigned i = 1; i < 100; i++)
        errors += halves[i - 1] > halves[i];
    for (unsigned i = 1; i < 128; i++)
        errors += doubles[i - 1] > doubles[i];
    result = errors;
    return (int)errors;
}
