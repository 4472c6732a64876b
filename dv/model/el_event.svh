// ============================================================================
// el_event.svh : event ring record
// ============================================================================

class el_event;
  localparam int MATCH        = 1;
  localparam int EVASION      = 2;
  localparam int HOLD_TIMEOUT = 3;
  localparam int TABLE_FULL   = 4;
  localparam int FLOW_END     = 5;
  localparam int RULE_LOADED  = 6;
  localparam int AXI_ERROR    = 7;

  int           kind;
  bit           direction;
  bit           overflow;
  bit           generation;
  bit           dropped;
  int           rule;
  bit    [31:0] slot;
  bit    [31:0] offset;
  bit    [31:0] aux;
  bit    [ 3:0] port;
  string        key;

  function new();
    kind       = 0;
    direction  = 0;
    overflow   = 0;
    generation = 0;
    dropped    = 0;
    rule       = 0;
    slot       = 0;
    offset     = 0;
    aux        = 0;
    port       = 0;
    key        = "";
  endfunction

  function void unpack(logic [255:0] record);
    kind       = int'(record[7:0]);
    direction  = record[8];
    overflow   = record[9];
    generation = record[10];
    dropped    = record[11];
    rule       = int'(record[31:16]);
    slot       = record[63:32];
    offset     = record[95:64];
    aux        = record[159:128];
    port       = record[163:160];
  endfunction

  // Fields that the model predicts; slot and time are the block's own. The
  // specification does not say which sequence number a HOLD_TIMEOUT record
  // carries, nor its port, so those two are left out for that type.
  function string signature();
    if (kind == HOLD_TIMEOUT)
      return $sformatf("type %0d dir %0d overflow %0d dropped %0d rule %0d aux %0d", kind,
                       direction, overflow, dropped, rule, aux);
    return $sformatf("type %0d dir %0d overflow %0d dropped %0d rule %0d offset %0d aux %0d port %0d",
                     kind, direction, overflow, dropped, rule, offset, aux, port);
  endfunction
endclass
