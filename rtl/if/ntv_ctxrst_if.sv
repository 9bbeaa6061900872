// Context reset fence
interface ntv_ctxrst_if;
  import ntv_pkg::*;

  // Held until every unit acknowledges
  logic req;
  ctx_t ctx;
  logic nal_done;
  logic dpb_done;
  logic mbsyn_done;
  logic be_done;

  modport host(output req, output ctx, input nal_done, input dpb_done, input mbsyn_done, input be_done);
  modport nal(input req, input ctx, output nal_done);
  modport dpb(input req, input ctx, output dpb_done);
  modport mbsyn(input req, input ctx, output mbsyn_done);
  modport bectl(input req, input ctx, output be_done);
endinterface
