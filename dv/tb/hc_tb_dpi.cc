// Stand-in for a model query that older model builds lack
extern "C" {

// The model's own definition replaces this one at link time. Until then the tests that
// need provider counts fail on the negative value.
__attribute__((weak)) long long hcm_provider_count(int) { return -1; }

}
