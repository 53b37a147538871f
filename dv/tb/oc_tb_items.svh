// =============================================================================
// oc_tb_items.svh : constrained-random command arguments
// =============================================================================

// These are randomized once per command, never per cycle, because the
// solver of one simulator manages only about a hundred calls a second.

class oc_logon_item;
  rand int unsigned group;
  rand int unsigned class_min;
  rand int unsigned cra_kbps;
  rand int unsigned rbdc_max_kbps;

  constraint c_group {group < NumGroups;}
  constraint c_class_min {
    class_min dist {
      0 := 60,
      [1 : 3] := 30,
      [4 : 5] := 10
    };
  }
  constraint c_cra {
    cra_kbps dist {
      0 := 10,
      [16 : 500] := 85,
      [501 : 2000] := 5
    };
  }
  constraint c_rbdc {rbdc_max_kbps <= 4096;}
endclass

class oc_carrier_item;
  rand int unsigned index;
  rand int unsigned carrier_class;
  rand bit          enable;

  constraint c_index {index < 16;}
  constraint c_class {
    carrier_class dist {
      [0 : 5] :/ 95,
      [6 : 7] :/ 5
    };
  }
  constraint c_enable {
    enable dist {
      1 := 75,
      0 := 25
    };
  }
endclass

class oc_modcod_item;
  rand int unsigned index;
  rand int          esn0_req;
  rand int unsigned payload;

  constraint c_index {index < NumModcods;}
  constraint c_req {esn0_req inside {[-140 : 380]};}
  constraint c_payload {
    payload dist {
      0 := 10,
      [60 : 1400] :/ 90
    };
  }
endclass
