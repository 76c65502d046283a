// Checkers bound to every router

`include "mar_defs.vh"
`include "mar_cover_monitor.sv"

// Read the mesh ports through the words, as a receiver accepts their flits
bind mar_router mar_router_view u_router_view (.*);
