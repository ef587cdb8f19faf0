// omr_eth_frame: one Ethernet frame as carried on the MAC client stream: bytes from the
// destination MAC address to the end of the CRC-32 trailer, no preamble and no FCS. tuser is the
// stream's error flag (RX: bad FCS or PHY error; TX: discard). Multi-byte accessors are
// big-endian (network order).
// Stream faults, for frames driven into a DUT's RX (omr_mac_rx_source; all off by default, each
// breaks the stream rules of the Transport document, "Frame layout"): tuser_beat >= 0 puts tuser
// on that beat instead of the last; keep_hole_byte >= 0 clears the tkeep bit of that byte of the
// frame (the byte is still counted in the frame's beats); no_tlast leaves tlast low on the last
// beat, so the frame runs into the next one on the stream. corrupted is set by the link model
// on a delivered frame whose bits it flipped, with corrupt_off the byte it flipped.
class omr_eth_frame extends omr_transaction;
    byte unsigned data[$];
    bit tuser;
    int unsigned seq;  // position in its stream, from 1 (set by the TX sink)
    longint unsigned cycle;  // clock cycle of the last beat (TX sink) or of delivery
    longint unsigned time_ps;  // cycle times the clock period, for pcap time stamps
    string origin;  // name of the component that produced it
    int tuser_beat;  // stream fault: beat carrying tuser (-1: the last, if tuser)
    int keep_hole_byte;  // stream fault: byte whose tkeep bit is cleared (-1: none)
    bit no_tlast;  // stream fault: tlast left low on the last beat
    bit corrupted;  // set by the link model when it flipped bits of this copy
    int corrupt_off;  // offset of the byte it flipped a bit of (-1: none)

    function new();
        super.new();
        data.delete();
        tuser          = 1'b0;
        seq            = 0;
        cycle          = 0;
        time_ps        = 0;
        origin         = "";
        tuser_beat     = -1;
        keep_hole_byte = -1;
        no_tlast       = 1'b0;
        corrupted      = 1'b0;
        corrupt_off    = -1;
    endfunction

    // A stream fault is set (the frame breaks the stream rules on purpose)
    function bit has_stream_fault();
        return tuser_beat >= 0 || keep_hole_byte >= 0 || no_tlast;
    endfunction

    function int unsigned len();
        return data.size();
    endfunction

    function omr_eth_frame copy();
        omr_eth_frame c;
        c                = new();
        c.data           = data;
        c.tuser          = tuser;
        c.seq            = seq;
        c.cycle          = cycle;
        c.time_ps        = time_ps;
        c.origin         = origin;
        c.tuser_beat     = tuser_beat;
        c.keep_hole_byte = keep_hole_byte;
        c.no_tlast       = no_tlast;
        c.corrupted      = corrupted;
        c.corrupt_off    = corrupt_off;
        return c;
    endfunction

    // Equal when the bytes and tuser are equal (stamps are not compared).
    virtual function bit compare(omr_transaction rhs, output string diff);
        omr_eth_frame r;
        diff = "";
        if (!$cast(r, rhs) || r == null) begin
            diff = "not a frame";
            return 1'b0;
        end
        if (r.data.size() != data.size()) begin
            diff = $sformatf("length %0d, expected %0d", r.data.size(), data.size());
            return 1'b0;
        end
        foreach (data[i]) begin
            if (data[i] != r.data[i]) begin
                diff = $sformatf("byte %0d is 0x%02h, expected 0x%02h", i, r.data[i], data[i]);
                return 1'b0;
            end
        end
        if (r.tuser != tuser) begin
            diff = $sformatf("tuser %0b, expected %0b", r.tuser, tuser);
            return 1'b0;
        end
        return 1'b1;
    endfunction

    // First max_bytes bytes in hex
    function string hex(int unsigned max_bytes = 16);
        string s;
        s = "";
        foreach (data[i]) begin
            if (i >= max_bytes) begin
                s = {s, " ..."};
                break;
            end
            s = {s, $sformatf("%s%02h", (i == 0) ? "" : " ", data[i])};
        end
        return s;
    endfunction

    virtual function string convert2string();
        return $sformatf(
            "frame seq=%0d len=%0d tuser=%0b cycle=%0d [%s]",
            seq,
            data.size(),
            tuser,
            cycle,
            hex(
                16
            )
        );
    endfunction

    function bit [15:0] get_u16(int unsigned off);
        return {data[off], data[off+1]};
    endfunction

    function bit [31:0] get_u32(int unsigned off);
        return {data[off], data[off+1], data[off+2], data[off+3]};
    endfunction

    function void set_u16(int unsigned off, bit [15:0] v);
        data[off]   = v[15:8];
        data[off+1] = v[7:0];
    endfunction

    function void set_u32(int unsigned off, bit [31:0] v);
        data[off]   = v[31:24];
        data[off+1] = v[23:16];
        data[off+2] = v[15:8];
        data[off+3] = v[7:0];
    endfunction

    protected static function int hex_digit(byte c);
        if (c >= "0" && c <= "9") return int'(c) - 48;
        if (c >= "a" && c <= "f") return int'(c) - 87;
        if (c >= "A" && c <= "F") return int'(c) - 55;
        return -1;
    endfunction

    // Read a frame from a text file of hex bytes (two digits each, separated by white space;
    // text from "//" or "#" to the end of a line is a comment). Returns 0 on a missing file or a
    // malformed byte.
    function bit load_hex(string path);
        int    fd;
        string line;
        data.delete();
        fd = $fopen(path, "r");
        if (fd == 0) begin
            omr_log::error("FRAME_FILE", $sformatf("cannot open %s", path));
            return 1'b0;
        end
        while (!$feof(
            fd
        )) begin
            int i;
            line = "";
            if ($fgets(line, fd) == 0) break;
            i = 0;
            while (i < line.len()) begin
                byte c;
                int  h;
                int  l;
                c = line[i];
                if (c == "#" || (c == "/" && i + 1 < line.len() && line[i+1] == "/")) break;
                h = hex_digit(c);
                if (h < 0) begin
                    if (c != " " && c != "\t" && c != "\n" && c != 8'd13) begin
                        omr_log::error("FRAME_FILE", $sformatf(
                                       "%s: unexpected character '%c'", path, c));
                        $fclose(fd);
                        return 1'b0;
                    end
                    i++;
                end else begin
                    l = (i + 1 < line.len()) ? hex_digit(line[i+1]) : -1;
                    if (l < 0) begin
                        omr_log::error("FRAME_FILE", $sformatf(
                                       "%s: odd hex digit in '%s'", path, line));
                        $fclose(fd);
                        return 1'b0;
                    end
                    data.push_back(byte'(h * 16 + l));
                    i += 2;
                end
            end
        end
        $fclose(fd);
        return 1'b1;
    endfunction
endclass
