// Full-size inlining

`verilator_config

// Keep the endpoint parts that do not take EP_ID, and the fabric hops, as modules of their own.
// Inlined, their 136 copies add close to 140 MB to the generated C++.
// Note that Verilator draws a variable's random start value from its instance and variable
// names, so for the same seed these modules start from other values than in an inlined build.
no_inline -module "ctm_ep_core"
no_inline -module "ctm_ep_slicer"
no_inline -module "ctm_async_fifo"
no_inline -module "ctm_fab_hop"
