-f formal/props.f
