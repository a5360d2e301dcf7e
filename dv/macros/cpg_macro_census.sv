// Count of the macro models built into a simulation
package cpg_macro_census;

  int instances = 0;
  int by_name[string];

  function automatic void add(string name);
    instances++;
    if (by_name.exists(name)) begin
      by_name[name]++;
    end else begin
      by_name[name] = 1;
    end
  endfunction

endpackage
