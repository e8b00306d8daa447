// Instance path helpers of the RAM probes

package bw_ram_probe_pkg;

  // Return the number after the first occurrence of key in text, or -1
  function automatic int index_after(string text, string key);
    for (int i = 0; i + key.len() <= text.len(); i++) begin
      if (text.substr(i, i + key.len() - 1) == key) begin
        int value;
        int j;
        value = 0;
        j = i + key.len();
        if (j >= text.len() || text[j] < "0" || text[j] > "9") return -1;
        while (j < text.len() && text[j] >= "0" && text[j] <= "9") begin
          value = 10 * value + (text[j] - "0");
          j++;
        end
        return value;
      end
    end
    return -1;
  endfunction

  function automatic bit contains(string text, string key);
    for (int i = 0; i + key.len() <= text.len(); i++)
    if (text.substr(i, i + key.len() - 1) == key) return 1;
    return 0;
  endfunction

endpackage
